`verilator_config

// Every waiver names its file and carries the reason above it.
