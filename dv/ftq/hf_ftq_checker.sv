`include "hf_defs.vh"

module hf_ftq_checker (
    input logic clk,
    input logic rst_n,
    input logic alloc_valid,
    input logic alloc_ready,
    input logic [`HF_FTQ_PTR_W-1:0] alloc_ptr,
    input logic [`HF_VA_W-1:0] alloc_start_pc,
    input logic [`HF_OFF_W-1:0] alloc_end,
    input logic alloc_taken,
    input logic [`HF_VA_W-1:0] alloc_target,
    input logic f2_valid,
    input logic [`HF_FTQ_PTR_W-1:0] f2_ptr,
    input logic [`HF_OFF_W-1:0] f2_end,
    input logic f2_taken,
    input logic [`HF_VA_W-1:0] f2_target,
    input logic [`HF_CFI_W-1:0] f2_cfi,
    input logic [1:0] f2_hcnt,
    input logic [1:0] f2_hbits,
    input logic [`HF_BPU_META_W-1:0] f2_meta,
    input logic rd_valid,
    input logic rd_all,
    input logic rd_keep,
    input logic rd_flush_self,
    input logic [`HF_FTQ_PTR_W-1:0] rd_ptr,
    input logic [`HF_OFF_W-1:0] rd_end,
    input logic rd_taken,
    input logic [`HF_VA_W-1:0] rd_target,
    input logic [`HF_CFI_W-1:0] rd_cfi,
    input logic [1:0] rd_hcnt,
    input logic [1:0] rd_hbits,
    input logic rd_mispred,
    input logic fq_valid,
    input logic fq_ready,
    input logic [`HF_FTQ_PTR_W-1:0] fq_ptr,
    input logic [`HF_VA_W-1:0] fq_start_pc,
    input logic fq_final,
    input logic be_commit_valid,
    input logic [`HF_FTQ_PTR_W-1:0] be_commit_ptr,
    input logic cm_hold_valid,
    input logic [`HF_FTQ_PTR_W-1:0] cm_hold_ptr,
    input logic cm_valid,
    input logic [`HF_FTQ_PTR_W-1:0] cm_ptr,
    input logic [1:0] cm_hcnt,
    input logic [1:0] cm_hbits,
    input logic cm_taken,
    input logic [`HF_CFI_W-1:0] cm_cfi,
    input logic [`HF_VA_W-1:0] cm_exit_pc,
    input logic cm_mispred,
    input logic tr_valid,
    input logic tr_ready,
    input logic [`HF_FTQ_PTR_W-1:0] tr_ptr,
    input logic [`HF_VA_W-1:0] tr_start_pc,
    input logic [`HF_OFF_W-1:0] tr_end,
    input logic tr_taken,
    input logic [`HF_VA_W-1:0] tr_target,
    input logic [`HF_CFI_W-1:0] tr_cfi,
    input logic tr_mispred,
    input logic [`HF_BPU_META_W-1:0] tr_meta,
    input logic pw_valid,
    input logic [`HF_FTQ_PTR_W-1:0] pw_ptr,
    input logic sw_valid,
    input logic [`HF_FTQ_PTR_W-1:0] sw_ptr,
    input logic pred_flush
);

  localparam int DEPTH = `HF_FTQ_DEPTH;
  localparam int IDX_W = `HF_FTQ_IDX_W;
  localparam int PTR_W = `HF_FTQ_PTR_W;

  typedef logic [PTR_W-1:0] ptr_t;

  typedef struct {
    longint seq;
    logic [`HF_VA_W-1:0] start_pc;
    logic [`HF_OFF_W-1:0] end_off;
    logic taken;
    logic [`HF_VA_W-1:0] target;
    logic [`HF_CFI_W-1:0] cfi;
    logic [1:0] hcnt;
    logic [1:0] hbits;
    logic mispred;
    bit meta_written;
    logic [`HF_BPU_META_W-1:0] meta;
  } entry_t;

  function automatic ptr_t ptr_inc(ptr_t p);
    if (p[IDX_W-1:0] == IDX_W'(DEPTH - 1)) return {~p[PTR_W-1], {IDX_W{1'b0}}};
    return {p[PTR_W-1], p[IDX_W-1:0] + 1'b1};
  endfunction

  function automatic bit younger(ptr_t a, ptr_t b);
    if (a[PTR_W-1] != b[PTR_W-1]) return a[IDX_W-1:0] < b[IDX_W-1:0];
    return a[IDX_W-1:0] > b[IDX_W-1:0];
  endfunction

  function automatic int occupancy(ptr_t head, ptr_t tail);
    int h = int'(head[IDX_W-1:0]);
    int t = int'(tail[IDX_W-1:0]);
    if (head[PTR_W-1] == tail[PTR_W-1]) return h - t;
    return h + DEPTH - t;
  endfunction

  // reference pointers, following the rewind rules of the contract
  ptr_t ref_enq;
  ptr_t ref_fetch;
  ptr_t ref_commit;
  ptr_t ref_train;
  entry_t ref_entry[DEPTH];
  longint seq_count;
  longint last_fetch_seq;
  longint last_commit_seq;
  longint committed[$];

  // A commit of the block that the backend redirect of this cycle rewrites is applied in the
  // next cycle, together with the registered rewrite.
  logic ref_wait_reg;
  // the pointer of the first block after the last backend rewind, whose entry and the next may
  // fill the queue past 46 blocks until that block has trained
  logic ref_reserve_valid;
  ptr_t ref_reserve_ptr;
  wire ref_wait_now = be_commit_valid && cm_hold_valid && cm_hold_ptr == ref_commit;
  wire commit_eff = (be_commit_valid && !ref_wait_now) || ref_wait_reg;

  ptr_t commit_next;
  ptr_t enq_now;
  ptr_t enq_view;
  ptr_t fetch_now;
  int alloc_limit;
  always_comb begin
    commit_next = commit_eff ? ptr_inc(ref_commit) : ref_commit;
    enq_now = ref_enq;
    if (rd_valid) enq_now = rd_all ? ref_commit : rd_keep ? ptr_inc(rd_ptr) : rd_ptr;
    enq_view = (rd_valid && rd_flush_self) ? enq_now : ref_enq;
    alloc_limit = ((rd_valid && rd_flush_self) || (ref_reserve_valid &&
        (ref_enq == ref_reserve_ptr || ref_enq == ptr_inc(ref_reserve_ptr)))) ? DEPTH : DEPTH - 2;
    // distances from the train pointer also order two pointers a whole queue apart
    fetch_now = (rd_valid && occupancy(ref_fetch, ref_train) > occupancy(enq_now, ref_train)) ?
        enq_now : ref_fetch;
  end

  wire rd_write = rd_valid && !rd_all && rd_keep;
  wire alloc_fire = alloc_valid && alloc_ready;
  wire fetch_fire = fq_valid && fq_ready;
  wire train_fire = tr_valid && tr_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      ref_enq <= '0;
      ref_fetch <= '0;
      ref_commit <= '0;
      ref_train <= '0;
      ref_wait_reg <= 1'b0;
      ref_reserve_valid <= 1'b0;
      seq_count = 0;
      last_fetch_seq = 0;
      last_commit_seq = 0;
      committed.delete();
    end else begin
      automatic ptr_t enq_after = alloc_fire ? ptr_inc(enq_now) : enq_now;
      automatic ptr_t fetch_after = fetch_fire ? ptr_inc(fetch_now) : fetch_now;
      automatic ptr_t train_after = ref_train;
      automatic int   cidx = int'(ref_commit[IDX_W-1:0]);

      // allocation, after the rewind of a registered backend redirect of this cycle
      assert (alloc_ready == (occupancy(enq_view, ref_train) < alloc_limit))
      else
        $error(
            "ftq: alloc_ready %0d with %0d entries held", alloc_ready, occupancy(enq_view, ref_train)
        );
      assert (alloc_ptr == enq_now)
      else $error("ftq: alloc_ptr %h, expected %h", alloc_ptr, enq_now);

      // fetch follows allocation order
      if (fetch_fire) begin
        automatic longint fseq;
        assert (fq_ptr == fetch_now)
        else $error("ftq: fetch of %h, expected %h", fq_ptr, fetch_now);
        if (fetch_now == enq_now) begin
          assert (alloc_fire)
          else $error("ftq: bypass fetch without an allocation");
          fseq = seq_count + 1;
          assert (fq_start_pc == alloc_start_pc)
          else $error("ftq: bypass start pc %h, expected %h", fq_start_pc, alloc_start_pc);
        end else begin
          fseq = ref_entry[fq_ptr[IDX_W-1:0]].seq;
          assert (fq_start_pc == ref_entry[fq_ptr[IDX_W-1:0]].start_pc)
          else
            $error(
                "ftq: fetch start pc %h, expected %h",
                fq_start_pc,
                ref_entry[fq_ptr[IDX_W-1:0]].start_pc
            );
        end
        assert (fseq > last_fetch_seq)
        else $error("ftq: block %0d fetched after block %0d", fseq, last_fetch_seq);
        last_fetch_seq = fseq;
      end else if (fq_valid) begin
        assert (fq_ptr == fetch_now)
        else $error("ftq: fetch head %h, expected %h", fq_ptr, fetch_now);
      end

      // commit in order, seeing a same-cycle rewrite
      assert (!(ref_wait_reg && be_commit_valid))
      else $error("ftq: commit of %h while a commit waits for its rewrite", be_commit_ptr);
      if (be_commit_valid && !ref_wait_reg) begin
        assert (be_commit_ptr == ref_commit)
        else $error("ftq: commit of %h, expected %h", be_commit_ptr, ref_commit);
      end
      if (commit_eff) begin
        automatic entry_t ce = ref_entry[cidx];
        if (rd_write && rd_ptr == ref_commit) begin
          ce.end_off = rd_end;
          ce.taken = rd_taken;
          ce.cfi = rd_cfi;
          ce.hcnt = rd_hcnt;
          ce.hbits = rd_hbits;
          ce.mispred = ce.mispred | rd_mispred;
        end
        assert (cm_valid && cm_ptr == ref_commit)
        else $error("ftq: commit output %0d %h, expected %h", cm_valid, cm_ptr, ref_commit);
        assert (ref_commit != ref_fetch && ce.seq > last_commit_seq && ce.seq <= last_fetch_seq)
        else
          $error(
              "ftq: block %0d committed out of order (last commit %0d, last fetch %0d, commit %h fetch %h)",
              ce.seq,
              last_commit_seq,
              last_fetch_seq,
              ref_commit,
              ref_fetch
          );
        assert (cm_hcnt == ce.hcnt && cm_hbits == ce.hbits && cm_taken == ce.taken &&
                cm_cfi == ce.cfi && cm_mispred == ce.mispred &&
                cm_exit_pc == {ce.start_pc[`HF_VA_W-1:`HF_WIN_OFF_W], ce.end_off, 1'b0})
        else $error("ftq: commit fields of block %0d differ", ce.seq);
        last_commit_seq = ce.seq;
        committed.push_back(ce.seq);
      end else begin
        assert (!cm_valid)
        else $error("ftq: cm_valid without a commit");
      end

      // training follows commit order and carries the f2 metadata
      if (train_fire) begin
        automatic int tidx = int'(tr_ptr[IDX_W-1:0]);
        assert (!pred_flush && tr_ptr == ref_train && committed.size() > 0)
        else $error("ftq: training of %h, expected %h", tr_ptr, ref_train);
        if (committed.size() > 0) begin
          automatic longint tseq = committed.pop_front();
          assert (ref_entry[tidx].seq == tseq)
          else $error("ftq: trained block %0d, expected %0d", ref_entry[tidx].seq, tseq);
        end
        assert (ref_entry[tidx].meta_written && tr_meta == ref_entry[tidx].meta)
        else $error("ftq: training metadata of block %0d differs", ref_entry[tidx].seq);
        assert (tr_start_pc == ref_entry[tidx].start_pc && tr_end == ref_entry[tidx].end_off &&
                tr_taken == ref_entry[tidx].taken && tr_target == ref_entry[tidx].target &&
                tr_cfi == ref_entry[tidx].cfi && tr_mispred == ref_entry[tidx].mispred)
        else $error("ftq: training fields of block %0d differ", ref_entry[tidx].seq);
        train_after = ptr_inc(ref_train);
      end
      if (pred_flush) begin
        committed.delete();
        train_after = commit_next;
      end

      // entry updates: allocation, then redirect, then f2
      if (f2_valid) begin
        automatic int fidx = int'(f2_ptr[IDX_W-1:0]);
        ref_entry[fidx].meta_written = 1'b1;
        ref_entry[fidx].meta = f2_meta;
        if (!(rd_write && rd_ptr[IDX_W-1:0] == f2_ptr[IDX_W-1:0])) begin
          ref_entry[fidx].end_off = f2_end;
          ref_entry[fidx].taken = f2_taken;
          ref_entry[fidx].target = f2_target;
          ref_entry[fidx].cfi = f2_cfi;
          ref_entry[fidx].hcnt = f2_hcnt;
          ref_entry[fidx].hbits = f2_hbits;
        end
      end
      if (rd_write) begin
        automatic int ridx = int'(rd_ptr[IDX_W-1:0]);
        // a mispredict applied to the block after a straddling transfer finds it at parcel 0
        assert (!(rd_mispred && rd_end == '0) || ref_entry[ridx].start_pc[`HF_WIN_OFF_W-1:1] == '0)
        else $error("ftq: mispredict rewrites %h to end at parcel 0 but it starts later", rd_ptr);
        ref_entry[ridx].end_off = rd_end;
        ref_entry[ridx].taken = rd_taken;
        ref_entry[ridx].target = rd_target;
        ref_entry[ridx].cfi = rd_cfi;
        ref_entry[ridx].hcnt = rd_hcnt;
        ref_entry[ridx].hbits = rd_hbits;
        ref_entry[ridx].mispred = ref_entry[ridx].mispred | rd_mispred;
      end
      if (alloc_fire) begin
        automatic int aidx = int'(enq_now[IDX_W-1:0]);
        seq_count++;
        ref_entry[aidx].seq = seq_count;
        ref_entry[aidx].start_pc = alloc_start_pc;
        ref_entry[aidx].end_off = alloc_end;
        ref_entry[aidx].taken = alloc_taken;
        ref_entry[aidx].target = alloc_target;
        ref_entry[aidx].cfi = `HF_CFI_NONE;
        ref_entry[aidx].hcnt = 2'd0;
        ref_entry[aidx].hbits = 2'd0;
        ref_entry[aidx].mispred = 1'b0;
        ref_entry[aidx].meta_written = 1'b0;
      end

      ref_enq <= enq_after;
      ref_fetch <= fetch_after;
      ref_commit <= commit_next;
      ref_train <= train_after;
      ref_wait_reg <= ref_wait_now;
      if (rd_valid && rd_flush_self) begin
        ref_reserve_valid <= 1'b1;
        ref_reserve_ptr <= enq_now;
      end else if (pred_flush || (train_fire && tr_ptr == ref_reserve_ptr)) begin
        ref_reserve_valid <= 1'b0;
      end
    end
  end

  // Predecoded transfers sit in a macro that training reads a cycle ahead, so no write
  // may reach an entry that has committed, or commits now, and waits for training.
  function automatic bit awaits_training(ptr_t p);
    automatic int distance = (int'(p[IDX_W-1:0]) + DEPTH - int'(ref_train[IDX_W-1:0])) % DEPTH;
    return distance < occupancy(commit_next, ref_train);
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      a_writeback_after_commit :
      assert (!(pw_valid && awaits_training(pw_ptr)))
      else $error("ftq: predecode write-back to %h after its commit", pw_ptr);
      a_straddle_after_commit :
      assert (!(sw_valid && awaits_training(sw_ptr)))
      else $error("ftq: straddle write to %h after its commit", sw_ptr);
    end
  end

  // pointer ranges
  property ptr_in_range(logic valid, ptr_t ptr);
    @(posedge clk) disable iff (!rst_n) valid |-> ptr[IDX_W-1:0] < IDX_W'(DEPTH);
  endproperty

  assert property (ptr_in_range(1'b1, alloc_ptr));
  assert property (ptr_in_range(fq_valid, fq_ptr));
  assert property (ptr_in_range(f2_valid, f2_ptr));
  assert property (ptr_in_range(rd_valid && !rd_all, rd_ptr));
  assert property (ptr_in_range(cm_valid, cm_ptr));
  assert property (ptr_in_range(tr_valid, tr_ptr));

  // queue order: train <= commit <= fetch <= enqueue
  assert property (@(posedge clk) disable iff (!rst_n) !younger(
      ref_train, ref_commit
  ) && !younger(
      ref_commit, ref_fetch
  ) && !younger(
      ref_fetch, ref_enq
  ) && occupancy(
      ref_enq, ref_train
  ) <= DEPTH);

  // training handshake holds until accepted, unless a predictor flush drops it
  assert property (@(posedge clk) disable iff (!rst_n)
      tr_valid && !tr_ready && !pred_flush |=> pred_flush || (tr_valid && $stable(
      tr_ptr
  ) && $stable(
      tr_meta
  ) && $stable(
      tr_end
  ) && $stable(
      tr_target
  )));

  assert property (@(posedge clk) disable iff (!rst_n) pred_flush |-> !tr_valid);

  // a registered restart is never applied with a commit, and a redirect names a live block
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid && rd_all |-> !commit_eff)
  else $error("ftq: commit in the cycle a restart is applied");
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid && !rd_all |->
      occupancy(rd_ptr, ref_train) < occupancy(ref_enq, ref_train))
  else $error("ftq: redirect of %h names a block that is not allocated", rd_ptr);

  // a committed block is never fetched again or discarded
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid && !rd_all |-> younger(
      rd_ptr, ref_commit
  ) || (rd_ptr == ref_commit) && (rd_keep || !commit_eff))
  else $error("ftq: redirect of %h names a committed block (commit %h)", rd_ptr, ref_commit);

  // final flag of every entry: set by F2 and by a redirect that keeps its block, cleared by
  // allocation, which wins
  bit ref_final[DEPTH];

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (ref_final[i]) ref_final[i] <= 1'b0;
    end else begin
      if (f2_valid) ref_final[int'(f2_ptr[IDX_W-1:0])] <= 1'b1;
      if (rd_write) ref_final[int'(rd_ptr[IDX_W-1:0])] <= 1'b1;
      if (alloc_fire) ref_final[int'(enq_now[IDX_W-1:0])] <= 1'b0;
    end
  end

  // the registered final flag describes the entry at the fetch pointer, low when it is empty
  assert property (@(posedge clk) disable iff (!rst_n)
      fq_final == (ref_fetch != ref_enq && ref_final[int'(ref_fetch[IDX_W-1:0])]))
  else $error("ftq: fq_final %0d at fetch pointer %h (enqueue %h)", fq_final, ref_fetch, ref_enq);

endmodule

bind hf_ftq hf_ftq_checker u_ftq_checker (.*);
