`verilator_config

// Each waiver names its rule, its file and the reason it is safe.
