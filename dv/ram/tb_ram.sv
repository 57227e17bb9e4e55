module hf_ram_sp_check #(
    parameter DEPTH = 256,
    parameter WIDTH = 32,
    parameter ADDR_W = 8,
    parameter OPS = 3000
) (
    input logic clk,
    output logic done,
    output int errors
);

  logic en;
  logic we;
  logic [ADDR_W-1:0] addr;
  logic [WIDTH-1:0] wdata;
  logic [WIDTH-1:0] rdata;
  logic [WIDTH-1:0] model[DEPTH];
  logic [WIDTH-1:0] expected;
  logic expect_valid;

  hf_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH),
      .ADDR_W(ADDR_W)
  ) dut (
      .clk(clk),
      .en(en),
      .we(we),
      .addr(addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
      word = (word << 32) | WIDTH'($urandom);
    end
    return word;
  endfunction

  initial begin
    done = 0;
    errors = 0;
    en = 0;
    we = 0;
    expect_valid = 0;
    for (int index = 0; index < DEPTH; index++) begin
      @(negedge clk);
      en = 1;
      we = 1;
      addr = ADDR_W'(index);
      model[index] = random_word();
      wdata = model[index];
    end
    for (int op = 0; op < OPS; op++) begin
      @(negedge clk);
      if (expect_valid && rdata !== expected) begin
        errors++;
        $display("FAIL ram_sp %0dx%0d: read %h expected %h", DEPTH, WIDTH, rdata, expected);
      end
      en = ($urandom % 4) != 0;
      we = ($urandom % 2) == 0;
      addr = ADDR_W'($urandom % DEPTH);
      wdata = random_word();
      // a write leaves the read data undefined
      if (en && we) begin
        model[addr] = wdata;
        expect_valid = 0;
      end
      if (en && !we) begin
        expected = model[addr];
        expect_valid = 1;
      end
    end
    done = 1;
  end

endmodule

module hf_ram_1r1w_check #(
    parameter DEPTH = 48,
    parameter WIDTH = 64,
    parameter ADDR_W = 6,
    parameter OPS = 3000
) (
    input logic clk,
    output logic done,
    output int errors
);

  logic re;
  logic we;
  logic [ADDR_W-1:0] raddr;
  logic [ADDR_W-1:0] waddr;
  logic [WIDTH-1:0] wdata;
  logic [WIDTH-1:0] rdata;
  logic [WIDTH-1:0] model[DEPTH];
  logic [WIDTH-1:0] expected;
  logic expect_valid;

  hf_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH),
      .ADDR_W(ADDR_W)
  ) dut (
      .clk(clk),
      .re(re),
      .raddr(raddr),
      .rdata(rdata),
      .we(we),
      .waddr(waddr),
      .wdata(wdata)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
      word = (word << 32) | WIDTH'($urandom);
    end
    return word;
  endfunction

  initial begin
    done = 0;
    errors = 0;
    re = 0;
    we = 0;
    expect_valid = 0;
    for (int index = 0; index < DEPTH; index++) begin
      @(negedge clk);
      we = 1;
      waddr = ADDR_W'(index);
      model[index] = random_word();
      wdata = model[index];
    end
    for (int op = 0; op < OPS; op++) begin
      @(negedge clk);
      if (expect_valid && rdata !== expected) begin
        errors++;
        $display("FAIL ram_1r1w %0dx%0d: read %h expected %h", DEPTH, WIDTH, rdata, expected);
      end
      re = ($urandom % 3) != 0;
      we = ($urandom % 2) == 0;
      raddr = ADDR_W'($urandom % DEPTH);
      waddr = (($urandom % 4) == 0) ? raddr : ADDR_W'($urandom % DEPTH);
      wdata = random_word();
      // a read of the row written in the same cycle is undefined
      if (re) begin
        expected = model[raddr];
        expect_valid = !(we && waddr == raddr);
      end
      if (we) model[waddr] = wdata;
    end
    done = 1;
  end

endmodule

module tb_ram;

  localparam CHECKS = 14;

  logic clk = 0;
  logic [CHECKS-1:0] done;
  int errors[CHECKS];

  always #5 clk = ~clk;

  hf_ram_sp_check #(.DEPTH(1024), .WIDTH(140), .ADDR_W(10)) c0 (.clk(clk), .done(done[0]), .errors(errors[0]));
  hf_ram_sp_check #(.DEPTH(256), .WIDTH(36), .ADDR_W(8)) c1 (.clk(clk), .done(done[1]), .errors(errors[1]));
  hf_ram_sp_check #(.DEPTH(4096), .WIDTH(4), .ADDR_W(12)) c2 (.clk(clk), .done(done[2]), .errors(errors[2]));
  hf_ram_sp_check #(.DEPTH(512), .WIDTH(16), .ADDR_W(9)) c3 (.clk(clk), .done(done[3]), .errors(errors[3]));
  hf_ram_sp_check #(.DEPTH(64), .WIDTH(300), .ADDR_W(6)) c4 (.clk(clk), .done(done[4]), .errors(errors[4]));
  hf_ram_sp_check #(.DEPTH(256), .WIDTH(256), .ADDR_W(8)) c5 (.clk(clk), .done(done[5]), .errors(errors[5]));
  hf_ram_sp_check #(.DEPTH(256), .WIDTH(33), .ADDR_W(8)) c6 (.clk(clk), .done(done[6]), .errors(errors[6]));
  hf_ram_sp_check #(.DEPTH(256), .WIDTH(100), .ADDR_W(8)) c7 (.clk(clk), .done(done[7]), .errors(errors[7]));
  hf_ram_sp_check #(.DEPTH(64), .WIDTH(48), .ADDR_W(6)) c8 (.clk(clk), .done(done[8]), .errors(errors[8]));
  hf_ram_1r1w_check #(.DEPTH(48), .WIDTH(1024), .ADDR_W(6)) c9 (.clk(clk), .done(done[9]), .errors(errors[9]));
  hf_ram_1r1w_check #(.DEPTH(48), .WIDTH(390), .ADDR_W(6)) c10 (.clk(clk), .done(done[10]), .errors(errors[10]));
  hf_ram_1r1w_check #(.DEPTH(256), .WIDTH(70), .ADDR_W(8)) c11 (.clk(clk), .done(done[11]), .errors(errors[11]));
  hf_ram_sp_check #(.DEPTH(1024), .WIDTH(4), .ADDR_W(10)) c12 (.clk(clk), .done(done[12]), .errors(errors[12]));
  hf_ram_sp_check #(.DEPTH(512), .WIDTH(8), .ADDR_W(9)) c13 (.clk(clk), .done(done[13]), .errors(errors[13]));

  initial begin
    int total;
    fork
      wait (&done);
      begin
        repeat (200000) @(posedge clk);
        $display("FAIL ram: watchdog");
        $fatal(1);
      end
    join_any
    total = 0;
    foreach (errors[index]) total += errors[index];
    if (total != 0) begin
      $display("FAIL ram: %0d mismatches", total);
      $fatal(1);
    end
    $display("PASS ram: %0d array shapes against their models", CHECKS);
    $finish;
  end

endmodule
