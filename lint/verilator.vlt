`verilator_config

// The clock gate holds the only intended latch, transparent while clk is low
lint_off -rule LATCH -file "*bw_clock_gate.v"
