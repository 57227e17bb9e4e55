`include "hf_defs.vh"

// a valid line of a two-way block has a valid partner in its set that links back to it
module hf_uopc_cache_checker #(
    parameter int SETS  = `HF_UC_SETS,
    parameter int WAYS  = `HF_UC_WAYS,
    parameter int WAY_W = `HF_UC_WAY_W
) (
    input logic clk,
    input logic rst_n,
    input logic [SETS*WAYS-1:0] valid_reg,
    input logic [SETS*WAYS-1:0] tail_reg,
    input logic [SETS*WAYS-1:0] pair_reg,
    input logic [SETS*WAYS*WAY_W-1:0] link_reg,
    input logic do_fill,
    input logic [WAYS-1:0] same,
    input logic [WAYS-1:0] set_pair,
    input logic [WAY_W-1:0] head_way
);

  // lines are stored way-major, as in the cache
  function automatic int line(int set, int way);
    return way * SETS + set;
  endfunction

  logic pairs_ok;
  int   bad_set;
  int   bad_way;

  always_comb begin
    pairs_ok = 1'b1;
    bad_set  = 0;
    bad_way  = 0;
    for (int s = 0; s < SETS; s++) begin
      for (int w = 0; w < WAYS; w++) begin
        int   e;
        int   p;
        int   f;
        logic ok;
        e  = line(s, w);
        p  = int'(link_reg[WAY_W*e+:WAY_W]);
        f  = line(s, p);
        ok = 1'b1;
        if (valid_reg[e] && pair_reg[e]) begin
          ok = p != w && p < WAYS && valid_reg[f] && pair_reg[f] && tail_reg[f] != tail_reg[e] &&
              int'(link_reg[WAY_W*f+:WAY_W]) == w;
        end else if (valid_reg[e]) begin
          ok = !tail_reg[e];
        end
        if (!ok && pairs_ok) begin
          pairs_ok = 1'b0;
          bad_set  = s;
          bad_way  = w;
        end
      end
    end
  end

  // fills that replace a two-way line of their own block from another head way, read by the
  // top-level testbench as a cover point
  int moved_pairs;

  always @(posedge clk) begin
    if (!rst_n) begin
      moved_pairs <= 0;
    end else if (do_fill && |(same & set_pair & ~(WAYS'(1) << head_way))) begin
      moved_pairs <= moved_pairs + 1;
    end
  end

  a_pair_linked :
  assert property (@(posedge clk) disable iff (!rst_n) pairs_ok)
  else $error("micro-op cache set %0d way %0d: two-way line without its partner", bad_set, bad_way);

endmodule

`ifndef HF_BUILD_E
bind hf_uopc_cache hf_uopc_cache_checker u_pair_checker (
    .clk(clk),
    .rst_n(rst_n),
    .valid_reg(valid_reg),
    .tail_reg(tail_reg),
    .pair_reg(pair_reg),
    .link_reg(link_reg),
    .do_fill(do_fill),
    .same(same),
    .set_pair(set_pair),
    .head_way(head_way)
);
`endif
