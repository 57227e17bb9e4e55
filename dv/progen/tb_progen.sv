module tb_progen;
  import hf_progen_pkg::*;

  initial begin
    hf_progen generator;
    string out;
    int unsigned seed;
    int unsigned budget;
    int unsigned functions;

    if (!$value$plusargs("out=%s", out)) $fatal(1, "progen: +out=<file.S> is required");
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("insns=%d", budget)) budget = 20000;
    if (!$value$plusargs("functions=%d", functions)) functions = 0;
    void'($urandom(seed));
    if (functions == 0) functions = $urandom_range(5, 10);

    generator = new(functions);
    generator.make_program(seed, budget);
    if (!generator.write(out)) $fatal(1, "progen: cannot write %s", out);
    $display("progen: %s seed %0d, %0d functions, %0d items, %0d bytes of code", out, seed,
             functions, generator.items_made, generator.w.offset);
    $display("progen: 32-bit instructions across window ends %0d, line ends %0d, page ends %0d",
             generator.w.window_straddles, generator.w.line_straddles,
             generator.w.page_straddles);
    $finish;
  end
endmodule
