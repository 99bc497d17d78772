[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top lve_intake_credit_formal_25g lve_pkg.sv lve_intake_credit.sv intake_credit.sv
prep -top lve_intake_credit_formal_25g

[files]
rtl/lve_pkg.sv
rtl/lve_intake_credit.sv
dv/formal/intake_credit.sv
