# Recovery and removal checks stay off until the reset nets have their buffers
set ::sta_recovery_removal_checks_enabled 0
