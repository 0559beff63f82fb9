package sfh_spc_arb_pkg;

  // scenario build, item list and exp table writes
  import "DPI-C" function void spc_arb_symbols(input int symbols);
  import "DPI-C" function int spc_arb_build(
    input string test,
    input int unsigned seed
  );
  import "DPI-C" function string spc_arb_error();
  import "DPI-C" function int spc_arb_item_count();
  import "DPI-C" function void spc_arb_item(
    input int index,
    output bit [314:0] data,
    output int idle,
    output int tag
  );
  import "DPI-C" function int spc_arb_exp_count();
  import "DPI-C" function void spc_arb_exp_get(
    input  int index,
    output int table_index,
    output int addr,
    output int data
  );

  // expectations from the model's in-order reference, per session
  import "DPI-C" function int spc_arb_epochs();
  import "DPI-C" function longint unsigned spc_arb_epoch_start(input int epoch);
  import "DPI-C" function longint unsigned spc_arb_epoch_end(input int epoch);
  import "DPI-C" function int spc_arb_expect(
    input int epoch,
    input longint unsigned seq,
    output int known,
    output int noop,
    output int has_record,
    output int symbol,
    output longint unsigned value
  );
  import "DPI-C" function int spc_arb_before(
    input int epoch,
    input int symbol,
    input longint unsigned limit,
    output longint unsigned seq,
    output longint unsigned value
  );
  import "DPI-C" function void spc_arb_final(
    input int symbol,
    output int stale,
    output longint unsigned applied,
    output longint unsigned value,
    output int fv_valid
  );

endpackage
