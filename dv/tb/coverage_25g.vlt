`verilator_config

// The AES pipeline is the same RTL in every build, and its lines are covered
// by its unit test and the 10G coverage builds. Left instrumented, it is most
// of the 25G coverage build's C++.
coverage_off -file "*rtl/lve_aes_pipe.sv"
coverage_off -file "*rtl/lve_aes_round.sv"
coverage_off -file "*rtl/lve_aes_sbox.sv"
