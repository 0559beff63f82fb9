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
    AG_MIX
  } agent_mode_e;

endpackage
