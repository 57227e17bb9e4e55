`include "hf_defs.vh"

class hf_tb_gshare;

  int unsigned storage_bits;
  int unsigned index_bits;
  int unsigned branches;
  int unsigned mispredicts;
  bit [1:0] counters[];
  bit [31:0] history;

  function new();
    int tag_widths[`HF_TAGE_TABLES] = '{8, 9, 9, 10, 11, 11, 12, 13};
    int unsigned entries;
    entries = `HF_TAGE_ROWS * `HF_BTB_SLOTS;
    storage_bits = 2 * `HF_BIM_ROWS * `HF_BTB_SLOTS;
    foreach (tag_widths[i])
      storage_bits += entries * (tag_widths[i] + `HF_TAGE_CTR_W + `HF_TAGE_U_W);

    // largest power-of-two count of 2-bit counters that fits
    index_bits = 0;
    while ((64'd2 << (index_bits + 1)) <= storage_bits) index_bits++;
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
