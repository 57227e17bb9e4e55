package hf_tb_pkg;

  localparam logic [63:0] PROG_BASE = 64'h0000_0000_8000_0000;
  localparam logic [35:0] PROG_VPN = 36'h0_0008_0000;

  // program window: 16 MiB from PROG_BASE, mapped page by page
  localparam int WINDOW_PAGE_BITS = 12;
  localparam int WINDOW_PAGES = 1 << WINDOW_PAGE_BITS;
  localparam int SUPER_PAGE_BITS = 9;
  localparam int WINDOW_SUPERPAGES = WINDOW_PAGES >> SUPER_PAGE_BITS;

  // physical regions of the scrambled pages, apart from the identity window
  localparam logic [31:0] SCRAMBLE_PPN_4K = 32'h0400_0000;
  localparam logic [31:0] SCRAMBLE_PPN_2M = 32'h0800_0000;

  // 1 MiB of backing memory, the RAM size the programs are linked for
  localparam int MEM_WORDS = 1 << 16;

  // pte bits
  localparam int PTE_V = 0;
  localparam int PTE_R = 1;
  localparam int PTE_X = 3;
  localparam int PTE_U = 4;
  localparam int PTE_A = 6;

  typedef struct packed {
    logic [31:0] ppn;
    logic [1:0]  level;
    logic [7:0]  perm;
  } hf_tb_map_t;

  typedef struct packed {
    logic [63:0] pc;
    logic [31:0] insn;
  } hf_tb_trace_t;

  // bijection on 12 bits: rotate left by 5, then flip a fixed pattern
  function automatic logic [11:0] permute12(input logic [11:0] value);
    logic [11:0] rotated;
    rotated = {value[6:0], value[11:7]};
    return rotated ^ 12'hA5C;
  endfunction

  function automatic logic [11:0] unpermute12(input logic [11:0] value);
    logic [11:0] flipped;
    flipped = value ^ 12'hA5C;
    return {flipped[4:0], flipped[11:5]};
  endfunction

  function automatic bit in_window(input logic [35:0] vpn);
    return vpn >= PROG_VPN && vpn < PROG_VPN + 36'(WINDOW_PAGES);
  endfunction

  // ppn of a 4 KiB page of the window
  function automatic logic [31:0] page_scramble(input logic [35:0] vpn);
    logic [11:0] index;
    index = 12'(vpn - PROG_VPN);
    return SCRAMBLE_PPN_4K | 32'(permute12(index));
  endfunction

  // leaf ppn of the 2 MiB page holding vpn (low 9 bits zero)
  function automatic logic [31:0] superpage_scramble(input logic [35:0] vpn);
    logic [11:0] index;
    index = 12'((vpn - PROG_VPN) >> SUPER_PAGE_BITS);
    return SCRAMBLE_PPN_2M | (32'(permute12(index)) << SUPER_PAGE_BITS);
  endfunction

  // address spaces after a switch map the window to further 4 KiB regions, one per ASID step.
  // The asid and ctx tests step from ASID 5 four times, so five spaces keep every step in a space
  // of its own; the stride keeps the last one below SCRAMBLE_PPN_2M.
  localparam int SPACES = 5;
  localparam logic [31:0] SPACE_STRIDE = 32'h0080_0000;

  // physical pages that stand in for other pages, and stores to apply to the memory model
  logic [31:0] alias_page[logic [31:0]];

  typedef struct {
    logic [63:0] addr;
    logic [7:0]  data;
  } hf_tb_store_t;
  hf_tb_store_t store_queue[$];

  // walker remaps requested by the backend: {vpn, vpn whose leaf it takes}
  logic [71:0] remap_queue[$];

  // Rising clock edges since time 0, and the edge at which the backend's current rename stall
  // ends (rename ready again), so that the walker and memory models can time answers to it. A
  // process at a rising edge reads the count of the edge before.
  longint unsigned clock_edges;
  longint unsigned rename_release_edge;

  // space of an ASID, for the walker and the memory model alike: ASID 5 + n maps the window into
  // space n, an ASID outside the spaces into space 0
  function automatic int space_of_asid(input logic [15:0] asid);
    int space;
    space = int'(asid) - 5;
    return space > 0 && space < SPACES ? space : 0;
  endfunction

  // address space of a scrambled physical page, or -1
  function automatic int space_of(input logic [43:0] pa);
    logic [31:0] ppn;
    ppn = pa[43:12];
    for (int space = 0; space < SPACES; space++)
    if (ppn >= SCRAMBLE_PPN_4K + 32'(space) * SPACE_STRIDE &&
        ppn < SCRAMBLE_PPN_4K + 32'(space) * SPACE_STRIDE + WINDOW_PAGES)
      return space;
    return -1;
  endfunction

  // program address behind a physical address, from any of the regions
  function automatic bit pa_to_prog(input logic [43:0] pa_in, output logic [63:0] addr);
    logic [31:0] ppn;
    logic [11:0] index;
    logic [43:0] pa;
    int space;
    pa = pa_in;
    if (alias_page.exists(pa[43:12])) pa = {alias_page[pa[43:12]], pa[11:0]};
    space = space_of(pa);
    if (space > 0) pa[43:12] = pa[43:12] - 32'(space) * SPACE_STRIDE;
    ppn  = pa[43:12];
    addr = '0;
    if (64'(pa) >= PROG_BASE && 64'(pa) < PROG_BASE + (64'(WINDOW_PAGES) << 12)) begin
      addr = 64'(pa);
      return 1'b1;
    end
    if (ppn >= SCRAMBLE_PPN_4K && ppn < SCRAMBLE_PPN_4K + WINDOW_PAGES) begin
      index = unpermute12(ppn[11:0]);
      addr  = PROG_BASE + (64'(index) << 12) + 64'(pa[11:0]);
      return 1'b1;
    end
    if (ppn >= SCRAMBLE_PPN_2M && ppn < SCRAMBLE_PPN_2M + (WINDOW_PAGES << SUPER_PAGE_BITS)) begin
      index = unpermute12(ppn[20:9]);
      if (32'(index) >= WINDOW_SUPERPAGES) return 1'b0;
      addr = PROG_BASE + (64'(index) << 21) + (64'(ppn[8:0]) << 12) + 64'(pa[11:0]);
      return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic logic [63:0] make_pte(input logic [31:0] ppn, input logic [7:0] perm);
    return {10'b0, 12'b0, ppn, 2'b0, perm};
  endfunction

  function automatic logic [63:0] make_satp(input logic [3:0] mode, input logic [15:0] asid,
                                            input logic [43:0] root_ppn);
    return {mode, asid, root_ppn};
  endfunction

  // reads "<pc> <insn>" lines; returns 0 when the file cannot be opened or a line is malformed
  function automatic bit read_trace(input string path, ref hf_tb_trace_t entries[$]);
    int fd;
    int count;
    string line;
    logic [63:0] pc;
    logic [31:0] insn;
    entries.delete();
    fd = $fopen(path, "r");
    if (fd == 0) return 1'b0;
    while ($fgets(
        line, fd
    ) > 0) begin
      if (line.len() <= 1) continue;
      count = $sscanf(line, "%h %h", pc, insn);
      if (count != 2) begin
        $fclose(fd);
        return 1'b0;
      end
      entries.push_back('{pc: pc, insn: insn});
    end
    $fclose(fd);
    return entries.size() != 0;
  endfunction

  // Failures of the run by class. Each is printed on a line that starts with its class, the first
  // 20 of a class unless the caller prints always (1) or leaves the line out (-1), and the
  // known-failure lists of the test targets waive by class.
  string run_name;
  int unsigned failures[string];

  function automatic void failure(input string kind, input string msg, input int print = 0);
    if (!failures.exists(kind)) failures[kind] = 0;
    failures[kind]++;
    if (print > 0 || print == 0 && failures[kind] <= 20)
      $display("FAILURE %s %s: [%0t] %s", kind, run_name, $time, msg);
    else if (print == 0 && failures[kind] == 21)
      $display("FAILURE %s %s: further failures of this class not printed", kind, run_name);
  endfunction

endpackage
