`timescale 1ps / 1ps

package sfh_tb_pkg;

  typedef enum int {
    AG_FULL,
    AG_PARTIAL,
    AG_SPLIT,
    AG_DUP,
    AG_LATE,
    AG_NEVER,
    AG_OVERLAP,
    AG_REVERSE,
    AG_MIX,
    AG_SCRIPT,
    AG_SHUFFLE
  } agent_mode_e;

  // answer of one gap in script mode
  typedef enum int {
    AS_FULL,
    AS_PARTIAL,
    AS_SPLIT,
    AS_SPAN,
    AS_DUP,
    AS_SLOW,
    AS_NEVER,
    AS_LATE,
    AS_PARTIAL_SILENT
  } answer_style_e;

endpackage
