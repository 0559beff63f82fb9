# reset nets stay unbuffered until repair_design, so recovery and removal are checked only from there on
sta::set_recovery_removal_checks_enabled 0
