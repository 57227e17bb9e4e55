`include "hf_defs.vh"

// one tagged table against a row model: a read sees every write and decay of
// earlier cycles, a decay clears its plane after the write of its own cycle
module tb_tage_table;

  localparam TAG_W = 8;
  localparam ENTRY_W = TAG_W + `HF_TAGE_CTR_W + `HF_TAGE_U_W;
  localparam ROW_BITS = 2 * ENTRY_W;
  localparam IDX_W = `HF_TAGE_ROW_W;
  localparam ROWS = `HF_TAGE_ROWS;
  localparam [ENTRY_W-1:0] ENTRY_INIT = {{TAG_W{1'b0}}, 3'd3, 2'd0};
  localparam [ROW_BITS-1:0] ROW_U_HIGH = {{(ENTRY_W - 2) {1'b0}}, 2'b10, {(ENTRY_W - 2) {1'b0}}, 2'b10};
  localparam [ROW_BITS-1:0] ROW_U_LOW = {{(ENTRY_W - 2) {1'b0}}, 2'b01, {(ENTRY_W - 2) {1'b0}}, 2'b01};
  localparam CYCLES = 60000;

  logic clk = 0;
  logic rst_n;
  logic flush;
  logic init_valid;
  logic [IDX_W-1:0] init_addr;
  logic rd_valid;
  logic [IDX_W-1:0] rd_idx;
  logic [ROW_BITS-1:0] rd_row;
  logic wr_valid;
  logic [IDX_W-1:0] wr_idx;
  logic [ROW_BITS-1:0] wr_row;
  logic decay_valid;
  logic decay_low;

  always #5 clk = ~clk;

  hf_tage_table #(
      .TAG_W(TAG_W)
  ) dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (flush),
      .init_valid (init_valid),
      .init_addr  (init_addr),
      .rd_valid   (rd_valid),
      .rd_idx     (rd_idx),
      .rd_row     (rd_row),
      .wr_valid   (wr_valid),
      .wr_idx     (wr_idx),
      .wr_row     (wr_row),
      .decay_valid(decay_valid),
      .decay_low  (decay_low)
  );

  logic [ROW_BITS-1:0] model[ROWS];
  logic [ROW_BITS-1:0] expected;
  bit expect_valid;
  int errors;
  int reads;
  int decays;
  int stale_reads;
  int bypass_reads;
  int decay_write_reads;
  bit [ROWS-1:0] decayed;
  // rows accepted in the previous cycle, which the table writes in this one
  bit last_write;
  logic [IDX_W-1:0] last_idx;

  function automatic logic [ROW_BITS-1:0] random_row();
    return ROW_BITS'({$urandom, $urandom});
  endfunction

  task automatic idle();
    flush = 0;
    init_valid = 0;
    rd_valid = 0;
    wr_valid = 0;
    decay_valid = 0;
  endtask

  // a sweep of the init phase, as the predictor runs it after reset and on a flush
  task automatic sweep();
    for (int row = 0; row < ROWS; row++) begin
      @(negedge clk);
      idle();
      flush = 1;
      init_valid = 1;
      init_addr = IDX_W'(row);
    end
    @(negedge clk);
    idle();
    foreach (model[row]) model[row] = {ENTRY_INIT, ENTRY_INIT};
    decayed = '0;
    expect_valid = 0;
    last_write = 0;
  endtask

  // rows drawn from a few hot rows, so that reads meet the writes of their rows
  function automatic logic [IDX_W-1:0] pick_row();
    if ($urandom % 4 != 0) return IDX_W'($urandom % 8) ^ IDX_W'(9'h0a4);
    return IDX_W'($urandom);
  endfunction

  task automatic traffic(int cycles, int read_pct, int write_pct, int decay_per_mille);
    bit plane_low;
    plane_low = 0;
    for (int cycle = 0; cycle < cycles; cycle++) begin
      @(negedge clk);
      if (expect_valid) begin
        reads++;
        if (rd_row !== expected) begin
          errors++;
          if (errors < 10)
            $display("FAIL tage_table cycle %0d: read %h expected %h", cycle, rd_row, expected);
        end
      end
      expect_valid = 0;
      idle();

      rd_valid = ($urandom % 100) < read_pct;
      rd_idx = pick_row();
      // half the reads that follow a write take its row
      if (last_write && $urandom % 2 == 0) rd_idx = last_idx;
      wr_valid = ($urandom % 100) < write_pct;
      wr_idx = pick_row();
      wr_row = random_row();
      decay_valid = ($urandom % 1000) < decay_per_mille;
      decay_low = plane_low;

      // read first, then the write, then the decay of this cycle
      if (rd_valid) begin
        expected = model[rd_idx];
        expect_valid = 1;
        if (decayed[rd_idx]) stale_reads++;
        if (last_write && rd_idx == last_idx) bypass_reads++;
        if (last_write && rd_idx == last_idx && decay_valid) decay_write_reads++;
      end
      last_write = wr_valid;
      last_idx = wr_idx;
      if (wr_valid) begin
        model[wr_idx] = wr_row;
        decayed[wr_idx] = 0;
      end
      if (decay_valid) begin
        decays++;
        decayed = '1;
        foreach (model[row]) model[row] &= ~(decay_low ? ROW_U_LOW : ROW_U_HIGH);
        plane_low = !plane_low;
      end
    end
    @(negedge clk);
    idle();
  endtask

  initial begin
    idle();
    rst_n = 0;
    repeat (3) @(negedge clk);
    rst_n = 1;
    sweep();

    // reads in most cycles beside writes in many
    traffic(CYCLES / 3, 90, 40, 20);
    traffic(CYCLES / 3, 40, 60, 5);
    sweep();
    traffic(CYCLES / 3, 70, 50, 50);

    if (decays < 100 || stale_reads < 1000 || bypass_reads < 1000 || decay_write_reads == 0) begin
      errors++;
      $display("FAIL tage_table: weak stimulus, %0d decays, %0d stale reads, %0d reads of the row being written, %0d of them beside a decay",
               decays, stale_reads, bypass_reads, decay_write_reads);
    end
    if (errors != 0) begin
      $display("FAIL tage_table: %0d mismatches in %0d reads", errors, reads);
      $fatal(1);
    end
    $display("PASS tage_table: %0d reads, %0d decays, %0d reads of decayed rows, %0d reads of the row being written (%0d beside a decay)",
             reads, decays, stale_reads, bypass_reads, decay_write_reads);
    $finish;
  end

endmodule
