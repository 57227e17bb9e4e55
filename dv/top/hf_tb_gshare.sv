`include "hf_defs.vh"

class hf_tb_gshare;

  int unsigned storage_bits;
  int unsigned index_bits;
  int unsigned branches;
  int unsigned mispredicts;
  bit [1:0] counters[];
  bit [31:0] history;

  // the storage of the bimodal and tagged tables of the build, P unless given
  function new(hf_tlm_pkg::hf_pred_build build = null);
    if (build == null) build = hf_tlm_pkg::hf_pred_build::p();
    storage_bits = build.storage_bits();
    index_bits = build.gshare_index_bits();
    counters = new[1 << index_bits];
    reset();
  endfunction

  function void reset();
    foreach (counters[i]) counters[i] = 2'd1;
    history = 0;
    branches = 0;
    mispredicts = 0;
  endfunction

  function void branch(bit [63:0] pc, bit taken);
    int unsigned index;
    bit [31:0] mask;
    mask  = (32'd1 << index_bits) - 1;
    index = ((pc[32:1]) ^ history) & mask;
    branches++;
    if (counters[index][1] != taken) mispredicts++;
    if (taken && counters[index] != 2'd3) counters[index]++;
    else if (!taken && counters[index] != 2'd0) counters[index]--;
    history = ((history << 1) | taken) & mask;
  endfunction

  // conditional branches of a trace, whose last entry has no successor and is skipped
  function void run(const ref bit [63:0] pcs[$], const ref bit [31:0] insns[$],
                    hf_tb_refdec refdec);
    reset();
    for (int i = 0; i + 1 < pcs.size(); i++) begin
      if (refdec.cfi_of(insns[i]) == `HF_CFI_BR)
        branch(pcs[i], pcs[i+1] != pcs[i] + hf_tb_refdec::insn_bytes(insns[i]));
    end
  endfunction

endclass
