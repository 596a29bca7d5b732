`verilator_config

// Line coverage is reported for the RTL alone, so the testbenches are left out of
// it to save simulation time. Their cover statements and covergroup bins still count.
coverage_off -file "dv/*"
