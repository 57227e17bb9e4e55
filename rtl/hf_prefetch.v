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
    input wire [`HF_PPN_W-1:0] lk_ppn,
    input wire wk_done,
    output wire probe_valid,
    output wire [`HF_VA_W-1:0] probe_va,
    output wire cmp_probe,
    output wire cmp_valid,
    output wire [`HF_PPN_W-1:0] cmp_tag
);

  localparam VA_W = `HF_VA_W;
  localparam PPN_W = `HF_PPN_W;
  localparam LINE_LSB = 6;
  localparam LINE_W = VA_W - LINE_LSB;

  // block taken from the FTQ
  reg block_valid_reg;
  reg [VA_W-1:0] block_va_reg;
  reg blocked_reg;

  // line of the last block probed or skipped
  reg last_valid_reg;
  reg [LINE_W-1:0] last_line_reg;

  // compare stage
  reg cmp_probe_reg;
  reg cmp_ok_reg;
  reg [PPN_W-1:0] cmp_tag_reg;

  wire active = enable && !stop;
  wire same_line = last_valid_reg && block_va_reg[VA_W-1:LINE_LSB] == last_line_reg;
  wire request = block_valid_reg && !same_line && !blocked_reg;
  wire read = request && port_free && room;
  wire issue = read && active;
  wire translated = lk_hit && !lk_fault;

  // A stop clears only the valid bits below, so a line read in the cycle that
  // stops prefetch still becomes the last line probed.
  wire done = (block_valid_reg && same_line) || (read && translated);

  // An untranslated or faulting page parks the block until a walk completes, because
  // prefetch starts no walk of its own and reports no fault.
  wire park = read && !translated;

  // The next block is taken only into a free register or over a block of the line
  // probed last, so pf_ready depends on flops alone. A block taken in a cycle that
  // stops prefetch is dropped.
  assign fq_ready = !block_valid_reg || same_line;
  wire take = fq_ready && fq_valid;

  always @(posedge clk) begin
    if (!rst_n || !active) begin
      block_valid_reg <= 1'b0;
    end else if (take) begin
      block_valid_reg <= 1'b1;
    end else if (done) begin
      block_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (take) begin
      block_va_reg <= fq_start_pc;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || !active || wk_done || take) begin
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
      cmp_probe_reg <= 1'b0;
      cmp_ok_reg <= 1'b0;
    end else begin
      cmp_probe_reg <= issue;
      cmp_ok_reg <= issue && translated;
    end
  end

  always @(posedge clk) begin
    if (read) begin
      cmp_tag_reg <= lk_ppn;
    end
  end

  // hf_fetch cancels the compare in a cycle that stops prefetch
  assign cmp_probe = cmp_probe_reg;
  assign cmp_valid = cmp_ok_reg;
  assign cmp_tag   = cmp_tag_reg;

endmodule
