yosys -import

read_slang -f rtl/hf_ifu_p.f --top hf_ifu
hierarchy -check -top hf_ifu
yosys proc
flatten
opt_clean

# latches, loops, undriven and multiply driven nets all fail the run
select -assert-none {t:$dlatch t:$adlatch t:$dlatchsr t:$sr}
check -assert
tee -o build/elab/stat.txt stat

# build E from its loop buffer, under the same checks
design -reset
read_slang -f rtl/hf_ifu_e.f --top hf_lbuf
hierarchy -check -top hf_lbuf
yosys proc
flatten
opt_clean
select -assert-none {t:$dlatch t:$adlatch t:$dlatchsr t:$sr}
check -assert
