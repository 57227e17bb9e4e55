`verilator_config

// every module of the netlist is verilated on its own, which bounds the memory of each run
hier_block -module "hf_ifu_netlist"
hier_block -module "*$hf_ifu.*"
