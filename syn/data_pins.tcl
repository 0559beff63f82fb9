# reset nets stay unbuffered until placement, so recovery and removal are checked only from there on
sta::set_recovery_removal_checks_enabled 0
