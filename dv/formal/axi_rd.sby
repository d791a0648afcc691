[tasks]
route
order

[options]
mode bmc
route: depth 18
order: depth 10

[engines]
smtbmc yices

[script]
route: read_slang --top pav_axi_rd -G DATA_W=16 pav_pkg.sv pav_fifo.sv pav_axi_arb.sv pav_axi_rd.sv pav_axi_rd_prop.sv
order: read_slang --top pav_axi_rd -G DATA_W=16 -D PAV_FORMAL_ORDER pav_pkg.sv pav_fifo.sv pav_axi_arb.sv pav_axi_rd.sv pav_axi_rd_prop.sv
prep -top pav_axi_rd

[files]
../../rtl/pav_pkg.sv
../../rtl/lib/pav_fifo.sv
../../rtl/axi/pav_axi_arb.sv
../../rtl/axi/pav_axi_rd.sv
pav_axi_rd_prop.sv
