package sfh_dpi_pkg;

  // state entry, SFH_SST_* layout of sfh_params.vh
  typedef bit [273:0] sfh_state_t;

  // status codes of the model
  localparam int SFH_M_OK = 0;
  localparam int SFH_M_PENDING = 1;

  // model life and configuration
  import "DPI-C" function void sfh_dpi_model_reset();
  import "DPI-C" function void sfh_dpi_apb_write(
    input int unsigned addr,
    input int unsigned data
  );
  import "DPI-C" function int unsigned sfh_dpi_cfg_read(input int unsigned addr);
  import "DPI-C" function void sfh_dpi_set_strict_lost(input int strict);

  // frame monitor: one call per beat seen at a port, the verdict comes back on tlast (else -1)
  import "DPI-C" function int sfh_dpi_frame_beat(
    input int line,
    input longint unsigned tdata,
    input byte unsigned tkeep,
    input bit tlast,
    input bit [1:0] tuser,
    input bit offer
  );
  // last frame decoded on a line
  import "DPI-C" function void sfh_dpi_frame_info(
    input int line,
    output longint unsigned session,
    output longint unsigned first,
    output int count,
    output int n_msgs,
    output int unknown_type,
    output int unknown_loc,
    output int snapshot
  );
  import "DPI-C" function int sfh_dpi_frame_msg(
    input int line,
    input int index,
    output longint unsigned seq,
    output int action,
    output int symbol,
    output int price,
    output int size,
    output int tick,
    output int flags
  );

  // block events from the record stream
  import "DPI-C" function int sfh_dpi_lost(
    input longint unsigned first,
    input longint unsigned length
  );
  import "DPI-C" function int sfh_dpi_session(
    input longint unsigned session,
    input longint unsigned expected_low48
  );
  import "DPI-C" function int sfh_dpi_restore(
    input int symbol,
    input longint unsigned n,
    output longint unsigned value,
    output int fv_valid
  );

  import "DPI-C" function void sfh_dpi_recovery_counts(
    output int late_fills,
    output int late_snaps,
    output int restores_due,
    output int undecided
  );
  import "DPI-C" function longint unsigned sfh_dpi_last_offered(input int symbol);
  import "DPI-C" function void sfh_dpi_settled();
  import "DPI-C" function void sfh_dpi_passed_end(input longint unsigned end_seq);

  // in-order reference
  import "DPI-C" function int sfh_dpi_expect(
    input longint unsigned seq,
    output int has_record,
    output int symbol,
    output longint unsigned value
  );
  import "DPI-C" function int sfh_dpi_advance(
    input  longint unsigned seq,
    output longint unsigned reached
  );
  import "DPI-C" function void sfh_dpi_symbol(
    input int symbol,
    output sfh_state_t st,
    output int stale
  );
  // last tick of a symbol at all 64 bits
  import "DPI-C" function longint unsigned sfh_dpi_symbol_tick(
    input int symbol,
    output int tick_valid
  );
  import "DPI-C" function int sfh_dpi_hedge(
    input int symbol,
    input longint unsigned fv,
    output int up
  );
  import "DPI-C" function int sfh_dpi_session_started(
    output longint unsigned session,
    output longint unsigned start
  );

  // arithmetic
  import "DPI-C" function longint unsigned sfh_dpi_microprice(
    input int unsigned bid,
    input int unsigned ask,
    input int unsigned bid_size,
    input int unsigned ask_size
  );
  import "DPI-C" function int unsigned sfh_dpi_alpha(
    input int tick_valid,
    input int unsigned dt
  );
  import "DPI-C" function longint unsigned sfh_dpi_ewma(
    input longint unsigned fv,
    input int fv_valid,
    input longint unsigned x,
    input int unsigned alpha
  );
  import "DPI-C" function int sfh_dpi_apply(
    inout sfh_state_t st,
    input int action,
    input longint unsigned seq,
    input int unsigned price,
    input int unsigned size,
    input int unsigned tick
  );
  import "DPI-C" function int sfh_dpi_snap(
    inout sfh_state_t st,
    input longint unsigned n,
    input int unsigned bid,
    input int unsigned bid_size,
    input int unsigned ask,
    input int unsigned ask_size,
    input int unsigned tick
  );

  // venue
  import "DPI-C" function void sfh_dpi_venue_init(
    input int unsigned seed,
    input int symbols
  );
  import "DPI-C" function int sfh_dpi_venue_knob(
    input string name,
    input longint unsigned value
  );
  import "DPI-C" function void sfh_dpi_venue_start();
  import "DPI-C" function int sfh_dpi_venue_apb_count();
  import "DPI-C" function void sfh_dpi_venue_apb_get(
    input int index,
    output int unsigned addr,
    output int unsigned data
  );
  import "DPI-C" function int unsigned sfh_dpi_venue_locator(input int symbol);
  import "DPI-C" function void sfh_dpi_venue_line_beat(
    input int line,
    input longint unsigned cycle,
    output longint unsigned tdata,
    output byte unsigned tkeep,
    output bit tvalid,
    output bit tlast,
    output bit tuser
  );
  import "DPI-C" function void sfh_dpi_venue_set_limit(input longint unsigned frames);
  import "DPI-C" function void sfh_dpi_venue_plan(
    input longint unsigned frame,
    input int plan,
    input int corrupt_kind
  );
  import "DPI-C" function void sfh_dpi_venue_session_at(
    input longint unsigned frame,
    input longint unsigned session,
    input longint unsigned first_seq
  );
  import "DPI-C" function longint unsigned sfh_dpi_venue_frames();
  import "DPI-C" function longint unsigned sfh_dpi_venue_next_seq();
  import "DPI-C" function int sfh_dpi_venue_idle();
  // offered frames are passed to the model inside C; returns 0 when none is left
  import "DPI-C" function int sfh_dpi_venue_offer_to_model(
    output int line,
    output int verdict,
    output longint unsigned cycle
  );
  import "DPI-C" function int sfh_dpi_venue_build_retx(
    input longint unsigned first,
    input int unsigned count,
    input int max_msgs
  );
  import "DPI-C" function int sfh_dpi_venue_build_retx_session(
    input longint unsigned session,
    input longint unsigned first,
    input int unsigned count,
    input int max_msgs
  );
  import "DPI-C" function int sfh_dpi_venue_build_exact(
    input int line,
    input longint unsigned session,
    input longint unsigned first,
    input int unsigned count
  );
  import "DPI-C" function int sfh_dpi_venue_build_snapshot(
    input int first_symbol,
    input int n_symbols,
    input longint unsigned as_of,
    input int max_records
  );
  import "DPI-C" function int sfh_dpi_venue_r_peek(
    output longint unsigned tdata,
    output byte unsigned tkeep,
    output bit tlast,
    output bit [1:0] tuser
  );
  import "DPI-C" function void sfh_dpi_venue_r_next(input longint unsigned cycle);
  import "DPI-C" function void sfh_dpi_venue_r_corrupt_next(input int kind);
  // corrupted frames queued per line and kind
  import "DPI-C" function int unsigned sfh_dpi_venue_injected(
    input int line,
    input int kind
  );
  // every message of a source frame for one symbol
  import "DPI-C" function void sfh_dpi_venue_frame_symbol(
    input longint unsigned frame,
    input int symbol
  );

endpackage
