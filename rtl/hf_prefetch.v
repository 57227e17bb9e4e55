`include "hf_defs.vh"

module hf_prefetch (
    input wire clk,
    input wire rst_n,
    input wire enable,
    input wire stop,
    input wire fq_valid,
    input wire [`HF_VA_W-1:0] fq_start_pc,
    output wire fq_ready,
    input wire port_free,
    input wire room,
    input wire lk_hit,
    input wire lk_fault,
    input wire wk_done,
    output wire probe_valid,
    output wire [`HF_VA_W-1:0] probe_va,
    output wire cmp_probe
);

  localparam VA_W = `HF_VA_W;
  localparam LINE_LSB = 6;
  localparam LINE_W = VA_W - LINE_LSB;

  // block taken from the FTQ
  reg block_valid_reg;
  reg [VA_W-1:0] block_va_reg;
  reg blocked_reg;

  // line of the last block probed or skipped
  reg last_valid_reg;
  reg [LINE_W-1:0] last_line_reg;

  // compare stage (P2)
  reg cmp_read_reg;
  reg cmp_probe_reg;

  wire active = enable && !stop;
  wire same_line = last_valid_reg && block_va_reg[VA_W-1:LINE_LSB] == last_line_reg;
  wire request = block_valid_reg && !same_line && !blocked_reg && !cmp_probe_reg;
  wire read = request && port_free && room;
  wire issue = read && active;

  // the ITLB answer of the P1 lookup is registered, so translation is known in P2
  wire translated = lk_hit && !lk_fault;

  // A stop clears only the valid bits, so a line read in the cycle that stops
  // prefetch still becomes the last line probed when P2 finds it translated.
  wire done = (block_valid_reg && same_line) || (cmp_read_reg && translated);

  // An untranslated or faulting page parks the block until a walk completes, because
  // prefetch starts no walk of its own and reports no fault. A walk response reported
  // in the P2 cycle wins over the park, since the lookup may have missed its fill.
  wire park = cmp_probe_reg && !translated;

  // The next block is taken into a free register, over a block of the line probed
  // last and in the P2 cycle of the held block, so pf_ready depends on flops alone.
  // A block taken while the held one parks is dropped unprobed, and so is one taken
  // in a cycle that stops prefetch.
  assign fq_ready = !block_valid_reg || same_line || cmp_probe_reg;
  wire take = fq_ready && fq_valid;
  wire load = take && !park;

  always @(posedge clk) begin
    if (!rst_n || !active) begin
      block_valid_reg <= 1'b0;
    end else if (load) begin
      block_valid_reg <= 1'b1;
    end else if (done) begin
      block_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (load) begin
      block_va_reg <= fq_start_pc;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || !active || wk_done || load) begin
      blocked_reg <= 1'b0;
    end else if (park) begin
      blocked_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      last_valid_reg <= 1'b0;
    end else if (done) begin
      last_valid_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (done) begin
      last_line_reg <= block_va_reg[VA_W-1:LINE_LSB];
    end
  end

  // The tag read is requested from flops, and hf_fetch enables it when the port
  // is free and the icache has room. A read in a cycle that stops prefetch is
  // not counted as a probe and its compare is never valid.
  assign probe_valid = request;
  assign probe_va = block_va_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      cmp_read_reg  <= 1'b0;
      cmp_probe_reg <= 1'b0;
    end else begin
      cmp_read_reg  <= read;
      cmp_probe_reg <= issue;
    end
  end

  // hf_fetch qualifies the compare with the ITLB answer and cancels it in a cycle that
  // stops prefetch
  assign cmp_probe = cmp_probe_reg;

endmodule
