# run from the repository root after dv/mutants/run.sh m17 has made its copy
[gold]
read_verilog -sv -I rtl/include rtl/hf_icache_mshr.v rtl/hf_icache.v rtl/ram/hf_ram_sp.v
blackbox hf_ram_sp
prep -top hf_icache

[gate]
read_verilog -sv -I rtl/include build/mutants/m17/rtl/hf_icache_mshr.v build/mutants/m17/rtl/hf_icache.v rtl/ram/hf_ram_sp.v
blackbox hf_ram_sp
prep -top hf_icache

[strategy sby]
use sby
depth 2
engine smtbmc yices
