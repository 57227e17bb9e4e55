yosys -import

# macros stay black boxes, cells take their function from the Liberty files
foreach lib $::env(GATE_MACRO_LIBS) {
  read_liberty -lib $lib
}
foreach lib $::env(GATE_CELL_LIBS) {
  read_liberty -ignore_miss_func $lib
}
read_verilog $::env(GATE_NETLIST)

hierarchy -check -top hf_ifu
flatten -noscopeinfo
hierarchy -top hf_ifu
opt_clean

# a cell without a function leaves its output undriven
check -assert

yosys rename hf_ifu hf_ifu_netlist
stat
write_verilog -noattr $::env(GATE_OUT)
