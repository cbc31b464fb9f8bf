`verilator_config

// Testbench code gets no line or branch counters, which keeps them out of the run time and
// the data. The cover properties under dv/coverage are still counted.
coverage_off -file "dv/*"
