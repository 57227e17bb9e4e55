// read-during-write of the RAM wrappers
//
// A read of a row written in the same cycle is undefined on the macros, and on a
// single-port array the write cycle itself leaves the read data undefined. The
// models return X for both. Each lane below follows one wrapper instance. Its
// read data is poisoned by such a read or write and cleared by the next clean
// read, and the assertion fires when the user consumes poisoned data. The user
// masks a colliding read by leaving used low in the cycles that follow it.
//
// With IDLE_LOST a cycle in which the port neither reads nor writes leaves the read data
// undefined as well, as the ASAP7 macro models do, so the user must take the data in
// the cycle after its read.

module hf_ram_rdw_checker #(
    parameter NAME = "ram",
    parameter LANES = 1,
    parameter ADDR_W = 6,
    parameter SINGLE_PORT = 0,
    parameter AFTER_READ = 0,
    parameter IDLE_LOST = 0,
    parameter KNOWN = 0
) (
    input wire clk,
    input wire rst_n,
    input wire [LANES-1:0] re,
    input wire [LANES*ADDR_W-1:0] raddr,
    input wire [LANES-1:0] we,
    input wire [LANES*ADDR_W-1:0] waddr,
    input wire [LANES-1:0] used
);

  reg [LANES-1:0] poison_reg;
  reg [LANES-1:0] idle_reg;
  reg [LANES-1:0] read_reg;
  int collisions[LANES];
  int masked[LANES];
  int known_uses[LANES];

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire same_row = raddr[lane*ADDR_W+:ADDR_W] == waddr[lane*ADDR_W+:ADDR_W];
      wire collide = SINGLE_PORT ? we[lane] : re[lane] && we[lane] && same_row;
      wire clean_read = re[lane] && !collide;
      wire port_idle = SINGLE_PORT ? !re[lane] && !we[lane] : !re[lane];

      // with AFTER_READ the user takes the data only in the cycle after its read
      wire consumed = used[lane] && (AFTER_READ == 0 || read_reg[lane]);

      always @(posedge clk) begin
        if (!rst_n) begin
          poison_reg[lane] <= 1'b0;
          idle_reg[lane] <= 1'b0;
          read_reg[lane] <= 1'b0;
        end else begin
          read_reg[lane] <= re[lane];
          idle_reg[lane] <= IDLE_LOST != 0 && port_idle;
          if (collide) begin
            poison_reg[lane] <= 1'b1;
            collisions[lane]++;
          end else if (clean_read) begin
            poison_reg[lane] <= 1'b0;
          end
          if (poison_reg[lane] && !consumed) masked[lane]++;
          if (KNOWN != 0 && poison_reg[lane] && consumed) known_uses[lane]++;
        end
      end

      // An instance listed as a known issue counts its uses and reports them at
      // the end instead of failing, until its user masks the read.
      if (KNOWN == 0) begin : g_check
        a_rdw_masked :
        assert property (@(posedge clk) disable iff (!rst_n) !(poison_reg[lane] && consumed))
        else $error("%s lane %0d: read data of a read-during-write is used", NAME, lane);
        a_idle_lost :
        assert property (@(posedge clk) disable iff (!rst_n) !(idle_reg[lane] && consumed))
        else $error("%s lane %0d: read data is used after an idle cycle", NAME, lane);
      end
    end
  endgenerate

  final begin
    int total;
    int unused;
    int used_known;
    total = 0;
    unused = 0;
    used_known = 0;
    foreach (collisions[index]) begin
      total += collisions[index];
      unused += masked[index];
      used_known += known_uses[index];
    end
    if (total > 0)
      $display("RDW %s: %0d undefined reads, %0d cycles of undefined data left unused", NAME, total, unused);
    if (used_known > 0)
      $display("RDW %s: KNOWN ISSUE, undefined read data used in %0d cycles", NAME, used_known);
  end

endmodule

// fetch target queue training macros, trusted only through the loaded view
bind hf_ftq_train hf_ram_rdw_checker #(
    .NAME  ("ftq.u_train"),
    .LANES (2),
    .ADDR_W(IDX_W)
) u_train_rdw_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .re   ({u_pd.re, u_meta.re}),
    .raddr({u_pd.raddr, u_meta.raddr}),
    .we   ({u_pd.we, u_meta.we}),
    .waddr({u_pd.waddr, u_meta.waddr}),
    .used ({view_ready && !pd_straddle_reg && |pd_valid_reg, view_ready && !pred_flush})
);

// checkpoint store of the global history
bind hf_ghist hf_ram_rdw_checker #(
    .NAME  ("ghist.u_ckpt"),
    .ADDR_W(CKPT_ADDR_W)
) u_ckpt_rdw_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .re   (u_ckpt.re),
    .raddr(u_ckpt.raddr),
    .we   (u_ckpt.we),
    .waddr(u_ckpt.waddr),
    .used (use_ram)
);

// corrector tables, summed in F1 unless the written row is taken instead
bind hf_tage_sc hf_ram_rdw_checker #(
    .NAME  ("tage_sc.u_ram"),
    .LANES (4),
    .ADDR_W(ROW_W)
) u_table_rdw_checker (
    .clk(clk),
    .rst_n(rst_n),
    .re({g_table[3].u_ram.re, g_table[2].u_ram.re, g_table[1].u_ram.re, g_table[0].u_ram.re}),
    .raddr({
      g_table[3].u_ram.raddr, g_table[2].u_ram.raddr, g_table[1].u_ram.raddr, g_table[0].u_ram.raddr
    }),
    .we({g_table[3].u_ram.we, g_table[2].u_ram.we, g_table[1].u_ram.we, g_table[0].u_ram.we}),
    .waddr({
      g_table[3].u_ram.waddr, g_table[2].u_ram.waddr, g_table[1].u_ram.waddr, g_table[0].u_ram.waddr
    }),
    .used({4{f1_valid_reg}} & ~{
      g_table[3].bypass_reg, g_table[2].bypass_reg, g_table[1].bypass_reg, g_table[0].bypass_reg
    })
);

`ifndef HF_BUILD_E
// micro-op cache data ways, taken by IF2 in every cycle after a read, because a fill
// never writes a way and set that is being read
bind hf_uopc_cache hf_ram_rdw_checker #(
    .NAME      ("uopc_cache.u_data"),
    .LANES     (6),
    .ADDR_W    (SET_W),
    .AFTER_READ(1)
) u_data_rdw_checker (
    .clk(clk),
    .rst_n(rst_n),
    .re({
      g_way[5].u_data.re,
      g_way[4].u_data.re,
      g_way[3].u_data.re,
      g_way[2].u_data.re,
      g_way[1].u_data.re,
      g_way[0].u_data.re
    }),
    .raddr({
      g_way[5].u_data.raddr,
      g_way[4].u_data.raddr,
      g_way[3].u_data.raddr,
      g_way[2].u_data.raddr,
      g_way[1].u_data.raddr,
      g_way[0].u_data.raddr
    }),
    .we({
      g_way[5].u_data.we,
      g_way[4].u_data.we,
      g_way[3].u_data.we,
      g_way[2].u_data.we,
      g_way[1].u_data.we,
      g_way[0].u_data.we
    }),
    .waddr({
      g_way[5].u_data.waddr,
      g_way[4].u_data.waddr,
      g_way[3].u_data.waddr,
      g_way[2].u_data.waddr,
      g_way[1].u_data.waddr,
      g_way[0].u_data.waddr
    }),
    .used({6{cmp_valid}})
);
`endif

// Icache tags are compared while a compare is valid. A data way counts only when it hit
// and was read in its half. The arrays are macros, so their data must not be used after
// an idle cycle.
bind hf_icache hf_ram_rdw_checker #(
    .NAME       ("icache"),
    .LANES      (12),
    .ADDR_W     (SET_W),
    .SINGLE_PORT(1),
    .IDLE_LOST  (1)
) u_array_rdw_checker (
    .clk(clk),
    .rst_n(rst_n),
    .re({
      g_way[3].u_data_hi.en && !g_way[3].u_data_hi.we,
      g_way[2].u_data_hi.en && !g_way[2].u_data_hi.we,
      g_way[1].u_data_hi.en && !g_way[1].u_data_hi.we,
      g_way[0].u_data_hi.en && !g_way[0].u_data_hi.we,
      g_way[3].u_data_lo.en && !g_way[3].u_data_lo.we,
      g_way[2].u_data_lo.en && !g_way[2].u_data_lo.we,
      g_way[1].u_data_lo.en && !g_way[1].u_data_lo.we,
      g_way[0].u_data_lo.en && !g_way[0].u_data_lo.we,
      g_way[3].u_tag.en && !g_way[3].u_tag.we,
      g_way[2].u_tag.en && !g_way[2].u_tag.we,
      g_way[1].u_tag.en && !g_way[1].u_tag.we,
      g_way[0].u_tag.en && !g_way[0].u_tag.we
    }),
    .raddr({
      g_way[3].u_data_hi.addr,
      g_way[2].u_data_hi.addr,
      g_way[1].u_data_hi.addr,
      g_way[0].u_data_hi.addr,
      g_way[3].u_data_lo.addr,
      g_way[2].u_data_lo.addr,
      g_way[1].u_data_lo.addr,
      g_way[0].u_data_lo.addr,
      g_way[3].u_tag.addr,
      g_way[2].u_tag.addr,
      g_way[1].u_tag.addr,
      g_way[0].u_tag.addr
    }),
    .we({
      g_way[3].u_data_hi.en && g_way[3].u_data_hi.we,
      g_way[2].u_data_hi.en && g_way[2].u_data_hi.we,
      g_way[1].u_data_hi.en && g_way[1].u_data_hi.we,
      g_way[0].u_data_hi.en && g_way[0].u_data_hi.we,
      g_way[3].u_data_lo.en && g_way[3].u_data_lo.we,
      g_way[2].u_data_lo.en && g_way[2].u_data_lo.we,
      g_way[1].u_data_lo.en && g_way[1].u_data_lo.we,
      g_way[0].u_data_lo.en && g_way[0].u_data_lo.we,
      g_way[3].u_tag.en && g_way[3].u_tag.we,
      g_way[2].u_tag.en && g_way[2].u_tag.we,
      g_way[1].u_tag.en && g_way[1].u_tag.we,
      g_way[0].u_tag.en && g_way[0].u_tag.we
    }),
    .waddr({
      g_way[3].u_data_hi.addr,
      g_way[2].u_data_hi.addr,
      g_way[1].u_data_hi.addr,
      g_way[0].u_data_hi.addr,
      g_way[3].u_data_lo.addr,
      g_way[2].u_data_lo.addr,
      g_way[1].u_data_lo.addr,
      g_way[0].u_data_lo.addr,
      g_way[3].u_tag.addr,
      g_way[2].u_tag.addr,
      g_way[1].u_tag.addr,
      g_way[0].u_tag.addr
    }),
    .used({
      {4{cmp_valid && rd_half_reg[WIN_SEL_W-1] && !ms_held_hit}} & way_hit & rd_ways_reg,
      {4{cmp_valid && !rd_half_reg[WIN_SEL_W-1] && !ms_held_hit}} & way_hit & rd_ways_reg,
      {4{cmp_valid}}
    })
);

// BTB ways: the data is compared while F1 holds a read and the written entry is not
// bypassed in its place
bind hf_btb hf_ram_rdw_checker #(
    .NAME  ("btb"),
    .LANES (4),
    .ADDR_W(SET_W)
) u_ram_rdw_checker (
    .clk(clk),
    .rst_n(rst_n),
    .re({g_way[3].u_ram.re, g_way[2].u_ram.re, g_way[1].u_ram.re, g_way[0].u_ram.re}),
    .raddr({g_way[3].u_ram.raddr, g_way[2].u_ram.raddr, g_way[1].u_ram.raddr, g_way[0].u_ram.raddr}),
    .we({g_way[3].u_ram.we, g_way[2].u_ram.we, g_way[1].u_ram.we, g_way[0].u_ram.we}),
    .waddr({g_way[3].u_ram.waddr, g_way[2].u_ram.waddr, g_way[1].u_ram.waddr, g_way[0].u_ram.waddr}),
    .used({4{s1_valid_reg}} & ~s1_bypass_reg)
);

// tagged, bimodal and ITTAGE tables: the read data leaves only in the cycle after a read,
// unless the written row is bypassed in its place
bind hf_tage_bank hf_ram_rdw_checker #(
    .NAME      ("tage_bank"),
    .ADDR_W    (ADDR_W),
    .AFTER_READ(1)
) u_ram_rdw_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .re   (u_ram.re),
    .raddr(u_ram.raddr),
    .we   (u_ram.we),
    .waddr(u_ram.waddr),
    .used (!bypass_reg)
);
