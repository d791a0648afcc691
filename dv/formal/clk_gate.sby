[options]
mode prove
depth 6
multiclock on

[engines]
smtbmc yices

[script]
read_slang --top pav_clk_gate pav_clk_gate.sv pav_clk_gate_prop.sv
prep -top pav_clk_gate

[files]
../../rtl/lib/pav_clk_gate.sv
pav_clk_gate_prop.sv
