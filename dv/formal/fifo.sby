[tasks]
depth3
depth4

[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
depth3: read_slang --top pav_fifo -G WIDTH=3 -G DEPTH=3 pav_fifo.sv pav_fifo_prop.sv
depth4: read_slang --top pav_fifo -G WIDTH=3 -G DEPTH=4 pav_fifo.sv pav_fifo_prop.sv
prep -top pav_fifo

[files]
../../rtl/lib/pav_fifo.sv
pav_fifo_prop.sv
