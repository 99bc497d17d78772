[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top lve_fifo_formal lve_fifo.sv fifo.sv
prep -top lve_fifo_formal

[files]
rtl/lve_fifo.sv
dv/formal/fifo.sv
