# Until placement the reset tree is one unbuffered net, so its recovery and
# removal checks would be far off and steer the repairs. We time data pins
# only in these stages, and the later stages time the reset pins again.
set ::sta_recovery_removal_checks_enabled 0
