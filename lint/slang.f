// Each waiver names the warning and the reason.
