`verilator_config
// Each waiver names its file and gives the reason.
