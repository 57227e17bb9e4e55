yosys -import

# latches, loops, undriven and multiply driven nets all fail the run
proc elaborate { file_list stat } {
  read_slang -f $file_list --top hf_ifu
  hierarchy -check -top hf_ifu
  yosys proc
  flatten
  opt_clean
  select -assert-none {t:$dlatch t:$adlatch t:$dlatchsr t:$sr}
  check -assert
  tee -o $stat stat
}

elaborate rtl/hf_ifu_p.f build/elab/stat.txt

design -reset
elaborate rtl/hf_ifu_e.f build/elab/stat_e.txt
