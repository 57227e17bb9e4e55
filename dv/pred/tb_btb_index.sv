`include "hf_defs.vh"

module tb_btb_index;
  import hf_tlm_pkg::*;

  logic clk = 0;
  always #5 clk = !clk;

  logic rst_n;
  logic sweep_valid;
  logic [9:0] sweep_idx;
  logic req_valid;
  logic [`HF_VA_W-1:0] req_pc;
  wire resp_hit;
  wire [1:0] resp_way;
  wire [`HF_BTB_SLOTS-1:0] resp_slot_valid;
  wire [`HF_BTB_SLOTS*`HF_OFF_W-1:0] resp_slot_off;
  wire [`HF_BTB_SLOTS*`HF_CFI_W-1:0] resp_slot_cfi;
  wire [`HF_BTB_SLOTS-1:0] resp_slot_rvc;
  wire [`HF_BTB_SLOTS*`HF_VA_W-1:0] resp_slot_target;
  wire [`HF_BTB_SLOTS-1:0] resp_slot_tway_valid;
  wire [`HF_BTB_SLOTS*2-1:0] resp_slot_tway;
  wire resp_ft_way_valid;
  wire [1:0] resp_ft_way;
  wire resp_cut;
  wire [`HF_BTB_META_W-1:0] resp_meta;
  logic upd_valid;
  logic [`HF_VA_W-1:0] upd_pc;
  logic [`HF_OFF_W-1:0] upd_end;
  logic upd_taken;
  logic [`HF_VA_W-1:0] upd_target;
  logic [`HF_BTB_SLOTS-1:0] upd_pd_valid;
  logic [`HF_BTB_SLOTS*`HF_OFF_W-1:0] upd_pd_off;
  logic [`HF_BTB_SLOTS*`HF_CFI_W-1:0] upd_pd_cfi;
  logic [`HF_BTB_SLOTS-1:0] upd_pd_rvc;
  logic [`HF_BTB_SLOTS*`HF_VA_W-1:0] upd_pd_target;
  logic upd_next_way_valid;
  logic [1:0] upd_next_way;
  logic [`HF_BTB_META_W-1:0] upd_meta;

  hf_btb dut (.*);

  bind hf_btb hf_btb_mon monitor (.*);

  int unsigned reads;
  int unsigned misses;

  // the set of a start by the rule the E table does not take: the block address, whose bits
  // 15:13 carry the start parcel, instead of the start itself
  function automatic int unsigned other_set(va_t start);
    va_t a = block_address(start);
    if (WinOffW == 5) return hf_btb_model::set_of(start);
    return a[13:4] ^ {a[3:1], 7'b0};
  endfunction

  task automatic idle();
    req_valid <= 0;
    req_pc <= '0;
    upd_valid <= 0;
    upd_pc <= '0;
    upd_end <= '0;
    upd_taken <= 0;
    upd_target <= '0;
    upd_pd_valid <= '0;
    upd_pd_off <= '0;
    upd_pd_cfi <= '0;
    upd_pd_rvc <= '0;
    upd_pd_target <= '0;
    upd_next_way_valid <= 0;
    upd_next_way <= '0;
    upd_meta <= '0;
    sweep_valid <= 0;
    sweep_idx <= '0;
  endtask

  // the answer two edges after the read is what the monitor compares and keeps
  task automatic read(va_t pc, output bit hit, output bit [`HF_BTB_META_W-1:0] meta);
    req_valid <= 1;
    req_pc <= pc;
    @(negedge clk);
    req_valid <= 0;
    @(negedge clk);
    hit = resp_hit;
    meta = resp_meta;
    @(negedge clk);
    reads++;
    if (!hit) misses++;
  endtask

  // a taken compressed JAL at the block's start parcel, to target
  task automatic train(va_t pc, va_t target, bit [`HF_BTB_META_W-1:0] meta);
    upd_valid <= 1;
    upd_pc <= pc;
    upd_end <= pc[OffW:1];
    upd_taken <= 1;
    upd_target <= target;
    upd_pd_valid <= 2'b01;
    upd_pd_off <= {OffW'(0), OffW'(pc[OffW:1])};
    upd_pd_cfi <= {3'd0, 3'(`HF_CFI_JAL)};
    upd_pd_rvc <= 2'b01;
    upd_pd_target <= {48'h0, target};
    upd_next_way_valid <= 0;
    upd_meta <= meta;
    @(negedge clk);
    upd_valid <= 0;
    repeat (6) @(negedge clk);
  endtask

  task automatic read_and_train(va_t pc);
    bit hit;
    bit [`HF_BTB_META_W-1:0] meta;
    read(pc, hit, meta);
    train(pc, pc + 48'h400, meta);
  endtask

  task automatic read_only(va_t pc);
    bit hit;
    bit [`HF_BTB_META_W-1:0] meta;
    read(pc, hit, meta);
  endtask

  function automatic int unsigned set_by(va_t start, bit by_model);
    return by_model ? hf_btb_model::set_of(start) : other_set(start);
  endfunction

  // Five starts of one set by one rule, the last of them in another set by the other rule, so
  // the fifth evicts the first only under the rule the unit follows. P has one rule.
  task automatic group(va_t base, bit by_model);
    va_t starts[$];
    va_t fifth;
    bit found = 0;
    for (int k = 1; k < 65536 && (starts.size() < BtbWays || !found); k++) begin
      va_t s = base ^ (va_t'(k) << 1);
      bit fresh = set_by(s, by_model) == set_by(base, by_model);
      foreach (starts[i])
      if (hf_btb_model::tag_of(starts[i]) == hf_btb_model::tag_of(s) &&
          starts[i][OffW:1] == s[OffW:1])
        fresh = 0;
      if (!fresh) continue;
      if (starts.size() < BtbWays) starts.push_back(s);
      else if (WinOffW == 5 || set_by(s, !by_model) != set_by(base, !by_model)) begin
        fifth = s;
        found = 1;
      end
    end
    if (!found) $fatal(1, "no group of %0d starts for %h", BtbWays + 1, base);
    starts.push_back(fifth);
    foreach (starts[i]) read_and_train(starts[i]);
    foreach (starts[i]) read_only(starts[i]);
  endtask

  // a start of the same set, tag and parcel as a trained one
  task automatic alias_of(va_t base);
    va_t other;
    bit found = 0;
    read_and_train(base);
    for (int i = 13; i < 40 && !found; i++)
    for (int j = i + 1; j < 44 && !found; j++) begin
      other = base ^ (va_t'(1) << i) ^ (va_t'(1) << j);
      found = hf_btb_model::set_of(other) == hf_btb_model::set_of(base) &&
          hf_btb_model::tag_of(other) == hf_btb_model::tag_of(base);
    end
    if (!found) $fatal(1, "no alias of %h", base);
    $display("btb index: %h aliases %h", other, base);
    read_only(other);
  endtask

  initial begin
    rst_n = 0;
    idle();
    repeat (4) @(negedge clk);
    rst_n <= 1;
    for (int i = 0; i < `HF_BTB_SETS; i++) begin
      sweep_valid <= 1;
      sweep_idx <= i[9:0];
      @(negedge clk);
    end
    sweep_valid <= 0;
    repeat (4) @(negedge clk);

    // an odd start parcel, so a[13] differs from start[13] in E
    group(48'h0000_8000_1242, 1);
    group(48'h0000_8004_5a26, 0);
    alias_of(48'h0000_8001_2346);
    alias_of(48'h0000_8003_0010);
    repeat (8) @(negedge clk);

    $display("btb index: %0d reads, %0d misses, monitor %0d checks, %0d mismatches", reads, misses,
             mon_checks, mon_errors);
    if (mon_checks < reads || reads == 0) $fatal(1, "btb index: reads left unchecked");
    if (mon_errors != 0) $fatal(1, "btb index: %0d mismatches", mon_errors);
    $display("PASS tb_btb_index");
    $finish;
  end

endmodule
