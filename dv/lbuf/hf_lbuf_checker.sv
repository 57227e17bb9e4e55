`include "hf_defs.vh"

module hf_lbuf_checker (
    input logic clk,
    input logic rst_n,
    input logic enable,
    input logic lk_hit,
    input logic lk_start,
    input logic [`HF_LB_REC_W-1:0] lk_index,
    input logic lk_issue,
    input logic lk_issue_lb,
    input logic lk_keep,
    input logic lk_drop,
    input logic read_valid,
    input logic [`HF_DEC_W-1:0] lane_valid,
    input logic cmp_ok,
    input logic ev_capture,
    input logic ev_discard,
    input logic ev_end_mismatch,
    input logic ev_end_redirect,
    input logic ev_end_flush,
    input logic ev_end_discard,
    input logic [1:0] state,
    input logic [`HF_LB_REC_W-1:0] last_record,
    input logic [`HF_LB_REC_W-1:0] expect_reg,
    input logic supply_reg,
    input logic started,
    input logic completed,
    input logic discard,
    input logic emptying,
    input logic emptied,
    input logic [`HF_LB_BANKS-1:0] bank_we,
    input logic [`HF_LB_BANKS-1:0] bank_re,
    input logic [`HF_LB_BANKS-1:0] write_we_reg,
    input logic may_append,
    input logic [`HF_UC_CNT_W-1:0] count_reg,
    input logic [`HF_LB_R_W-1:0] record_reg[`HF_LB_RECORDS]
);

  localparam logic [1:0] CAPTURING = 2'd1;
  localparam logic [1:0] CAPTURED = 2'd2;
  localparam POS_W = `HF_LB_POS_W;
  localparam CNT_W = `HF_UC_CNT_W;

  // the D1 lanes of a group run from lane 0
  a_lanes_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n) (lane_valid & (lane_valid + 1'b1)) == 0);

  // handshakes of the IF0 port
  a_issue_lb_on_hit :
  assert property (@(posedge clk) disable iff (!rst_n) lk_issue_lb |-> lk_issue && lk_start);
  a_hit_has_start :
  assert property (@(posedge clk) disable iff (!rst_n) lk_hit |-> lk_start);
  // a trial is decided in the cycle after its issue, and only one issued from the loop buffer
  a_trial_decided_next :
  assert property (@(posedge clk) disable iff (!rst_n)
      lk_keep || lk_drop |-> $past(lk_issue_lb && !lk_hit));
  a_keep_or_drop :
  assert property (@(posedge clk) disable iff (!rst_n) !(lk_keep && lk_drop));
  c_trial :
  cover property (@(posedge clk) disable iff (!rst_n) lk_issue_lb && !lk_hit);
  c_trial_kept :
  cover property (@(posedge clk) disable iff (!rst_n) lk_keep);
  c_trial_dropped :
  cover property (@(posedge clk) disable iff (!rst_n) lk_drop);
  a_hit_needs_body :
  assert property (@(posedge clk) disable iff (!rst_n) lk_hit |-> enable && state == CAPTURED);
  a_index_in_body :
  assert property (@(posedge clk) disable iff (!rst_n)
      state == CAPTURED |-> lk_index <= last_record);
  // reset empties the body at the end of its first cycle
  bit reset_before = 1'b0;
  always_ff @(posedge clk) reset_before <= !rst_n;
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n && reset_before |-> !lk_hit && !cmp_ok);
  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      !$isunknown({lk_hit, cmp_ok, ev_capture, ev_discard, ev_end_mismatch, ev_end_redirect,
                   ev_end_flush, ev_end_discard}));

  // slots are written from C while capturing, a cycle later, and never read then
  a_write_capturing :
  assert property (@(posedge clk) disable iff (!rst_n)
      |bank_we |-> state == CAPTURING || started);
  a_write_registered :
  assert property (@(posedge clk) disable iff (!rst_n) |bank_we |=> write_we_reg == $past(bank_we));
  a_write_data_loaded :
  assert property (@(posedge clk) disable iff (!rst_n) |bank_we |-> may_append);
  a_no_collision :
  assert property (@(posedge clk) disable iff (!rst_n) (write_we_reg & bank_re) == 0);
  a_read_captured :
  assert property (@(posedge clk) disable iff (!rst_n) |bank_re |-> state == CAPTURED);
  a_read_requested :
  assert property (@(posedge clk) disable iff (!rst_n) |bank_re |-> read_valid);
  a_cmp_captured :
  assert property (@(posedge clk) disable iff (!rst_n) cmp_ok |-> state == CAPTURED);

  // pipeline registers hold without a read
  a_if2_holds :
  assert property (@(posedge clk) disable iff (!rst_n) !read_valid |=> $stable(count_reg));

  // supply and its ends
  a_supply_on_body :
  assert property (@(posedge clk) disable iff (!rst_n) supply_reg |-> state == CAPTURED);
  a_one_end_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
      $onehot0({ev_end_mismatch, ev_end_redirect, ev_end_flush, ev_end_discard}));
  a_end_after_supply :
  assert property (@(posedge clk) disable iff (!rst_n)
      $rose(rst_n) or !(ev_end_mismatch || ev_end_redirect || ev_end_flush || ev_end_discard) or
      $past(supply_reg));
  a_expect_rewinds :
  assert property (@(posedge clk) disable iff (!rst_n) completed |=> expect_reg == 0);

  // capture events
  a_capture_event :
  assert property (@(posedge clk) disable iff (!rst_n) completed |=> ev_capture);
  a_captured_after_event :
  assert property (@(posedge clk) disable iff (!rst_n)
      ev_capture && !$past(started) |-> state == CAPTURED);
  a_start_not_discarded :
  assert property (@(posedge clk) disable iff (!rst_n) started || completed |-> !discard);

  // a body named by the backend or stale supplies nothing in its last cycle
  a_no_hit_emptying :
  assert property (@(posedge clk) disable iff (!rst_n) emptying |-> !lk_hit);
  a_emptied_empty :
  assert property (@(posedge clk) disable iff (!rst_n) emptied |=> state == 2'd0);

  // A captured body takes consecutive slots of the ring and at most 48 of them. A record
  // without slots follows a dangling one and is the block that predicts its straddle taken.
  logic packed_ok;
  always_comb begin
    logic [POS_W:0] next_first;
    logic [POS_W:0] total;
    logic empty;
    packed_ok  = 1'b1;
    next_first = {1'b0, record_reg[0][`HF_LB_R_FIRST+:POS_W]};
    total = '0;
    if (record_reg[0][`HF_LB_R_COUNT+:CNT_W] == 0) packed_ok = 1'b0;
    for (int r = 0; r < `HF_LB_RECORDS; r++) begin
      if (r <= last_record) begin
        empty = record_reg[r][`HF_LB_R_COUNT+:CNT_W] == 0;
        if (!empty && record_reg[r][`HF_LB_R_FIRST+:POS_W] != next_first[POS_W-1:0])
          packed_ok = 1'b0;
        if (empty && (r == 0 || !record_reg[r == 0 ? 0 : r-1][`HF_LB_R_DANGLE] ||
                      !record_reg[r][`HF_LB_R_SKIP] || !record_reg[r][`HF_LB_R_TAKEN] ||
                      record_reg[r][`HF_LB_R_DANGLE] || record_reg[r][`HF_LB_R_END+:`HF_OFF_W] != 0))
          packed_ok = 1'b0;
        next_first = next_first + record_reg[r][`HF_LB_R_COUNT+:CNT_W];
        if (next_first >= `HF_LB_UOPS) next_first = next_first - `HF_LB_UOPS;
        total = total + record_reg[r][`HF_LB_R_COUNT+:CNT_W];
      end
    end
    if (total > `HF_LB_UOPS) packed_ok = 1'b0;
  end

  a_body_packed :
  assert property (@(posedge clk) disable iff (!rst_n) state == CAPTURED |-> packed_ok);

endmodule

bind hf_lbuf hf_lbuf_checker u_lbuf_checker (.*);
