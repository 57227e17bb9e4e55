`verilator_config

// every submodule of the netlist is verilated on its own, which bounds the memory of each run
hier_block -module "*$hf_ifu.*"
