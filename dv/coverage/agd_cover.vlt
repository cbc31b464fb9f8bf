`verilator_config

// Testbench code carries no line or branch points, so it costs no simulation time. The cover
// properties under dv/coverage are still counted.
coverage_off -file "dv/*"
