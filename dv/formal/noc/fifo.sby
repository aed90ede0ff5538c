[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS --top fifo_formal cmg_fifo.sv fifo_formal.sv
prep -top fifo_formal

[files]
rtl/cmg_fifo.sv
dv/formal/noc/fifo_formal.sv
