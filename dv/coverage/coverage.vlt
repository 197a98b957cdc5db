// Coverage scope: the RTL units only
`verilator_config

// Count lines and branches of rtl/ alone. Testbench code and the assertion checkers are
// left out to keep the tests fast, and the cover properties of the checkers still count.
coverage_off -file "*dv/*"
coverage_off -file "*rtl/checkers/*"
coverage_off -file "*rtl/mbist/checkers/*"
coverage_off -file "*rtl/ssn/checkers/*"
