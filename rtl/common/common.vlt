`verilator_config
// the synchronizer output is the block's asynchronous reset, so its flops are both clocked and used as a reset
lint_off -rule SYNCASYNCNET -file "*/sfh_rst_sync.v"
