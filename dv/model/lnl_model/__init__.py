"""Transaction-level reference model of Lunel-LBIST."""
