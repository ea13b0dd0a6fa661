# Data checks before placement

# Leave recovery and removal out. The reset net reaches every register unbuffered
# until placement repairs it, and its delay now would only mislead repair. The
# hook runs inside a procedure, hence the global name.
set ::sta_recovery_removal_checks_enabled 0
