`include "hf_defs.vh"

interface tb_ftq_if (
    input logic clk
);
  logic rst_n;
  logic alloc_valid;
  logic alloc_ready;
  logic [`HF_FTQ_PTR_W-1:0] alloc_ptr;
  logic [`HF_VA_W-1:0] alloc_start_pc;
  logic alloc_va_bad;
  logic alloc_va_ovf;
  logic [`HF_OFF_W-1:0] alloc_end;
  logic alloc_taken;
  logic [`HF_VA_W-1:0] alloc_target;
  logic alloc_way_valid;
  logic [1:0] alloc_way;
  logic f2_valid;
  logic [`HF_FTQ_PTR_W-1:0] f2_ptr;
  logic [`HF_OFF_W-1:0] f2_end;
  logic f2_taken;
  logic [`HF_VA_W-1:0] f2_target;
  logic [`HF_CFI_W-1:0] f2_cfi;
  logic [1:0] f2_hcnt;
  logic [1:0] f2_hbits;
  logic [`HF_BTB_SLOTS-1:0] f2_slot_valid;
  logic [`HF_BTB_SLOTS*`HF_OFF_W-1:0] f2_slot_off;
  logic [`HF_BTB_SLOTS*`HF_CFI_W-1:0] f2_slot_cfi;
  logic [`HF_BPU_META_W-1:0] f2_meta;
  logic rd_valid;
  logic rd_all;
  logic rd_keep;
  logic rd_flush_self;
  logic [`HF_FTQ_PTR_W-1:0] rd_ptr;
  logic [`HF_OFF_W-1:0] rd_end;
  logic rd_taken;
  logic [`HF_VA_W-1:0] rd_target;
  logic [`HF_CFI_W-1:0] rd_cfi;
  logic [1:0] rd_hcnt;
  logic [1:0] rd_hbits;
  logic rd_mispred;
  logic [`HF_FTQ_PTR_W-1:0] lk_ptr;
  logic [`HF_VA_W-1:0] lk_start_pc;
  logic [`HF_BTB_SLOTS-1:0] lk_slot_valid;
  logic [`HF_BTB_SLOTS*`HF_OFF_W-1:0] lk_slot_off;
  logic [`HF_BTB_SLOTS*`HF_CFI_W-1:0] lk_slot_cfi;
  logic fq_valid;
  logic fq_ready;
  logic [`HF_FTQ_PTR_W-1:0] fq_ptr;
  logic [`HF_VA_W-1:0] fq_start_pc;
  logic fq_va_bad;
  logic [`HF_FTQ_DEPTH-1:0] va_ovf;
  logic [`HF_OFF_W-1:0] fq_end;
  logic fq_taken;
  logic [`HF_VA_W-1:0] fq_target;
  logic fq_way_valid;
  logic [1:0] fq_way;
  logic [`HF_FTQ_PTR_W-1:0] pe_ptr;
  logic pe_final;
  logic [`HF_OFF_W-1:0] pe_end;
  logic pe_taken;
  logic [`HF_VA_W-1:0] pe_target;
  logic [`HF_CFI_W-1:0] pe_cfi;
  logic [`HF_FTQ_PTR_W-1:0] de_ptr;
  logic de_final;
  logic [`HF_OFF_W-1:0] de_end;
  logic de_taken;
  logic [`HF_VA_W-1:0] de_target;
  logic [`HF_CFI_W-1:0] de_cfi;
  logic pw_valid;
  logic [`HF_FTQ_PTR_W-1:0] pw_ptr;
  logic [`HF_BTB_SLOTS-1:0] pw_slot_valid;
  logic [`HF_BTB_SLOTS*`HF_OFF_W-1:0] pw_slot_off;
  logic [`HF_BTB_SLOTS*`HF_CFI_W-1:0] pw_slot_cfi;
  logic [`HF_BTB_SLOTS-1:0] pw_slot_rvc;
  logic [`HF_BTB_SLOTS*`HF_VA_W-1:0] pw_slot_target;
  logic sw_valid;
  logic [`HF_FTQ_PTR_W-1:0] sw_ptr;
  logic [`HF_CFI_W-1:0] sw_cfi;
  logic [`HF_VA_W-1:0] sw_target;
  logic hw_valid;
  logic [`HF_FTQ_PTR_W-1:0] hw_ptr;
  logic [1:0] hw_way;
  logic be_commit_valid;
  logic [`HF_FTQ_PTR_W-1:0] be_commit_ptr;
  logic cm_valid;
  logic [`HF_FTQ_PTR_W-1:0] cm_ptr;
  logic [1:0] cm_hcnt;
  logic [1:0] cm_hbits;
  logic cm_taken;
  logic [`HF_CFI_W-1:0] cm_cfi;
  logic [`HF_VA_W-1:0] cm_exit_pc;
  logic [`HF_VA_W-1:0] cm_ret_addr;
  logic cm_mispred;
  logic tr_valid;
  logic tr_ready;
  logic [`HF_FTQ_PTR_W-1:0] tr_ptr;
  logic [`HF_VA_W-1:0] tr_start_pc;
  logic [`HF_OFF_W-1:0] tr_end;
  logic tr_taken;
  logic [`HF_VA_W-1:0] tr_target;
  logic [`HF_CFI_W-1:0] tr_cfi;
  logic tr_mispred;
  logic [`HF_BTB_SLOTS-1:0] tr_slot_valid;
  logic [`HF_BTB_SLOTS*`HF_OFF_W-1:0] tr_slot_off;
  logic [`HF_BTB_SLOTS*`HF_CFI_W-1:0] tr_slot_cfi;
  logic [`HF_BTB_SLOTS-1:0] tr_pd_valid;
  logic [`HF_BTB_SLOTS*`HF_OFF_W-1:0] tr_pd_off;
  logic [`HF_BTB_SLOTS*`HF_CFI_W-1:0] tr_pd_cfi;
  logic [`HF_BTB_SLOTS-1:0] tr_pd_rvc;
  logic [`HF_BTB_SLOTS*`HF_VA_W-1:0] tr_pd_target;
  logic tr_way_valid;
  logic [1:0] tr_way;
  logic tr_next_way_valid;
  logic [1:0] tr_next_way;
  logic [`HF_BPU_META_W-1:0] tr_meta;
  logic pred_flush;
  logic [`HF_EV_W-1:0] events;
endinterface

package tb_ftq_pkg;
  import hf_tlm_pkg::*;

  typedef bit [`HF_BPU_META_W-1:0] meta_t;

  function automatic va_t random_va();
    va_t value;
    value = {$urandom, $urandom};
    value[0] = 1'b0;
    return value;
  endfunction

  function automatic meta_t random_meta();
    meta_t value;
    for (int i = 0; i < `HF_BPU_META_W / 32; i++) value[32*i+:32] = $urandom;
    return value;
  endfunction

  function automatic bit [2:0] random_exit_kind();
    case ($urandom_range(
        5
    ))
      0: return `HF_CFI_BR;
      1: return `HF_CFI_JAL;
      2: return `HF_CFI_CALL;
      3: return `HF_CFI_JALR;
      4: return `HF_CFI_ICALL;
      default: return `HF_CFI_RET;
    endcase
  endfunction

  class ftq_entry;
    ptr_t ptr;
    longint serial;
    longint alloc_cycle;
    // allocation
    va_t start_pc;
    bit va_bad;
    bit va_ovf;
    bit [3:0] a_end;
    bit a_taken;
    va_t a_target;
    bit a_way_valid;
    bit [1:0] a_way;
    // final prediction
    bit final_done;
    bit [3:0] block_end;
    bit taken;
    va_t target;
    bit [2:0] cfi;
    bit [1:0] hcnt;
    bit [1:0] hbits;
    bit [Slots-1:0] slot_valid;
    bit [Slots*4-1:0] slot_off;
    bit [Slots*3-1:0] slot_cfi;
    meta_t meta;
    bit mispred;
    // fetch side
    bit delivered;
    longint delivered_cycle;
    bit pd_seen;
    bit [Slots-1:0] pd_valid;
    bit [Slots*4-1:0] pd_off;
    bit [Slots*3-1:0] pd_cfi;
    bit [Slots-1:0] pd_rvc;
    bit [Slots*VaW-1:0] pd_target;
    bit hw_seen;
    bit [1:0] hw_way;
    // backend
    bit committed;
    longint commit_cycle;

    function void rewrite(bit [3:0] block_end, bit taken, va_t target, bit [2:0] cfi,
                          bit [1:0] hcnt, bit [1:0] hbits);
      this.block_end = block_end;
      this.taken = taken;
      this.target = target;
      this.cfi = cfi;
      this.hcnt = hcnt;
      this.hbits = hbits;
    endfunction

    function va_t window_base();
      va_t base = start_pc;
      base[4:0] = '0;
      return base;
    endfunction
  endclass

  class ftq_knobs;
    rand int unsigned alloc_pct;
    rand int unsigned f2_pct;
    rand int unsigned fq_pct;
    rand int unsigned commit_pct;
    rand int unsigned tr_pct;
    rand int unsigned rd_pct;
    rand int unsigned stall_pct;
    constraint c_ranges {
      alloc_pct inside {[30 : 95]};
      f2_pct inside {[50 : 100]};
      fq_pct inside {[30 : 100]};
      commit_pct inside {[20 : 90]};
      tr_pct inside {[30 : 100]};
      rd_pct inside {[1 : 8]};
      stall_pct inside {[0 : 3]};
    }
  endclass

  // what the testbench drives in one cycle
  class ftq_plan;
    bit alloc;
    ftq_entry alloc_entry;
    bit f2;
    ftq_entry f2_entry;
    bit [3:0] f2_end;
    bit f2_taken;
    va_t f2_target;
    bit [2:0] f2_cfi;
    bit [1:0] f2_hcnt;
    bit [1:0] f2_hbits;
    bit [Slots-1:0] f2_slot_valid;
    bit [Slots*4-1:0] f2_slot_off;
    bit [Slots*3-1:0] f2_slot_cfi;
    meta_t f2_meta;
    bit rd;
    bit rd_all;
    bit rd_keep;
    bit rd_backend;
    ftq_entry rd_entry;
    bit [3:0] rd_end;
    bit rd_taken;
    va_t rd_target;
    bit [2:0] rd_cfi;
    bit [1:0] rd_hcnt;
    bit [1:0] rd_hbits;
    bit rd_mispred;
    bit pw;
    ftq_entry pw_entry;
    bit [Slots-1:0] pw_slot_valid;
    bit [Slots*4-1:0] pw_slot_off;
    bit [Slots*3-1:0] pw_slot_cfi;
    bit [Slots-1:0] pw_slot_rvc;
    bit [Slots*VaW-1:0] pw_slot_target;
    bit sw;
    ftq_entry sw_entry;
    bit [2:0] sw_cfi;
    va_t sw_target;
    bit hw;
    ftq_entry hw_entry;
    bit [1:0] hw_way;
    bit commit;
    ftq_entry commit_entry;
    bit fq_ready;
    bit tr_ready;
    bit pred_flush;
    ftq_entry lk_entry;
    ftq_entry pe_entry;
    ftq_entry de_entry;
  endclass

  class ftq_env;
    virtual tb_ftq_if vif;
    longint cycle;
    int errors;
    int checks;
    longint watchdog_limit;
    ftq_knobs knobs;
    bit trace;

    // model: every entry not yet freed, oldest first
    ftq_entry q[$];
    ptr_t enq_ptr;
    // the two pointers after the last backend rewind may fill the queue to the last entry
    bit reserve_valid;
    ptr_t reserve_first;
    longint serial;
    ftq_entry f2_q[$];
    ftq_entry hw_q[$];
    ftq_entry pw_q[$];
    longint hw_due[$];
    longint pw_due[$];

    // directed control
    bit commit_on = 1;
    bit alloc_on = 1;
    bit pred_flush;
    int tr_stall;
    bit force_tr_ready;
    bit tr_ready_value;
    ftq_plan forced;

    // liveness and statistics
    int alloc_starved;
    int tr_starved;
    int counts[string];
    longint ev_commit_expected;
    longint ev_cond_expected;
    longint ev_commit_seen;
    longint ev_cond_seen;

    function new(virtual tb_ftq_if vif);
      this.vif = vif;
      knobs = new();
    endfunction

    function void error(string text);
      errors++;
      if (errors <= 30) $display("[%0d] ERROR ftq: %s", cycle, text);
    endfunction

    function int live_count();
      return q.size();
    endfunction

    function ftq_entry first_undelivered();
      foreach (q[i]) if (!q[i].committed && !q[i].delivered) return q[i];
      return null;
    endfunction

    function ftq_entry oldest_uncommitted();
      foreach (q[i]) if (!q[i].committed) return q[i];
      return null;
    endfunction

    function int index_of(ftq_entry entry);
      foreach (q[i]) if (q[i] == entry) return i;
      return -1;
    endfunction

    function ftq_entry train_candidate();
      if (q.size() > 0 && q[0].committed && q[0].commit_cycle < cycle) return q[0];
      return null;
    endfunction

    task idle_inputs();
      vif.alloc_valid <= 0;
      vif.alloc_start_pc <= '0;
      vif.alloc_va_bad <= 0;
      vif.alloc_va_ovf <= 0;
      vif.alloc_end <= '0;
      vif.alloc_taken <= 0;
      vif.alloc_target <= '0;
      vif.alloc_way_valid <= 0;
      vif.alloc_way <= '0;
      vif.f2_valid <= 0;
      vif.f2_ptr <= '0;
      vif.f2_end <= '0;
      vif.f2_taken <= 0;
      vif.f2_target <= '0;
      vif.f2_cfi <= '0;
      vif.f2_hcnt <= '0;
      vif.f2_hbits <= '0;
      vif.f2_slot_valid <= '0;
      vif.f2_slot_off <= '0;
      vif.f2_slot_cfi <= '0;
      vif.f2_meta <= '0;
      vif.rd_valid <= 0;
      vif.rd_all <= 0;
      vif.rd_keep <= 0;
      vif.rd_flush_self <= 0;
      vif.rd_ptr <= '0;
      vif.rd_end <= '0;
      vif.rd_taken <= 0;
      vif.rd_target <= '0;
      vif.rd_cfi <= '0;
      vif.rd_hcnt <= '0;
      vif.rd_hbits <= '0;
      vif.rd_mispred <= 0;
      vif.lk_ptr <= '0;
      vif.fq_ready <= 0;
      vif.pe_ptr <= '0;
      vif.de_ptr <= '0;
      vif.pw_valid <= 0;
      vif.pw_ptr <= '0;
      vif.pw_slot_valid <= '0;
      vif.pw_slot_off <= '0;
      vif.pw_slot_cfi <= '0;
      vif.pw_slot_rvc <= '0;
      vif.pw_slot_target <= '0;
      vif.sw_valid <= 0;
      vif.sw_ptr <= '0;
      vif.sw_cfi <= '0;
      vif.sw_target <= '0;
      vif.hw_valid <= 0;
      vif.hw_ptr <= '0;
      vif.hw_way <= '0;
      vif.be_commit_valid <= 0;
      vif.be_commit_ptr <= '0;
      vif.tr_ready <= 0;
      vif.pred_flush <= 0;
    endtask

    task reset(int cycles = 3);
      @(negedge vif.clk);
      vif.rst_n <= 0;
      idle_inputs();
      repeat (cycles) begin
        @(negedge vif.clk);
        cycle++;
      end
      vif.rst_n <= 1;
      q.delete();
      f2_q.delete();
      hw_q.delete();
      pw_q.delete();
      hw_due.delete();
      pw_due.delete();
      enq_ptr = '0;
      reserve_valid = 0;
      alloc_starved = 0;
      tr_starved = 0;
      ev_commit_expected = 0;
      ev_cond_expected = 0;
      ev_commit_seen = 0;
      ev_cond_seen = 0;
    endtask

    function ftq_entry new_entry();
      ftq_entry entry = new();
      entry.serial = serial++;
      entry.start_pc = random_va();
      entry.va_bad = $urandom_range(15) == 0;
      entry.va_ovf = entry.va_bad && $urandom_range(1);
      entry.a_end = $urandom_range(15);
      entry.a_taken = $urandom_range(1);
      entry.a_target = random_va();
      entry.a_way_valid = $urandom_range(1);
      entry.a_way = $urandom_range(3);
      return entry;
    endfunction

    function void random_rewrite(ftq_plan plan);
      plan.rd_end = $urandom_range(15);
      plan.rd_taken = $urandom_range(1);
      plan.rd_target = random_va();
      plan.rd_cfi = plan.rd_taken ? random_exit_kind() : `HF_CFI_NONE;
      plan.rd_hcnt = $urandom_range(2);
      plan.rd_hbits = $urandom_range(3);
    endfunction

    function void random_f2(ftq_plan plan);
      plan.f2_end = $urandom_range(15);
      plan.f2_taken = $urandom_range(1);
      plan.f2_target = random_va();
      plan.f2_cfi = plan.f2_taken ? random_exit_kind() : `HF_CFI_NONE;
      plan.f2_hcnt = $urandom_range(2);
      plan.f2_hbits = $urandom_range(3);
      plan.f2_slot_valid = $urandom_range(3);
      plan.f2_slot_off = $urandom;
      plan.f2_slot_cfi = $urandom;
      plan.f2_meta = random_meta();
    endfunction

    // blocks a redirect leaves in place
    function bit survives(ftq_plan plan, ftq_entry entry);
      int at, named;
      if (!plan.rd) return 1;
      if (entry.committed) return 1;
      if (plan.rd_all) return 0;
      at = index_of(entry);
      named = index_of(plan.rd_entry);
      if (at < 0) return 0;
      return plan.rd_keep ? at <= named : at < named;
    endfunction

    function ftq_plan random_plan();
      ftq_plan plan = new();
      ftq_entry candidate;
      ftq_entry eligible[$];

      // commit the oldest block once it is final, delivered and seen by predecode and fetch
      candidate = oldest_uncommitted();
      if (commit_on && candidate != null && candidate.final_done && candidate.delivered &&
          candidate.pd_seen && candidate.hw_seen && $urandom_range(
              99
          ) < knobs.commit_pct) begin
        plan.commit = 1;
        plan.commit_entry = candidate;
      end

      // redirect
      if (!pred_flush && $urandom_range(99) < knobs.rd_pct) begin
        foreach (q[i])
        if (!q[i].committed && q[i].final_done && (!plan.commit || q[i] != plan.commit_entry))
          eligible.push_back(q[i]);
        case ($urandom_range(
            9
        ))
          0: begin
            if (!plan.commit) begin
              plan.rd = 1;
              plan.rd_all = 1;
            end
          end
          1, 2: begin
            // rewrite the block being committed
            if (plan.commit) begin
              plan.rd = 1;
              plan.rd_keep = 1;
              plan.rd_entry = plan.commit_entry;
            end
          end
          3, 4, 5: begin
            if (eligible.size() > 0) begin
              plan.rd = 1;
              plan.rd_keep = 0;
              plan.rd_entry = eligible[$urandom_range(eligible.size()-1)];
            end
          end
          default: begin
            if (eligible.size() > 0) begin
              plan.rd = 1;
              plan.rd_keep = 1;
              plan.rd_entry = eligible[$urandom_range(eligible.size()-1)];
            end
          end
        endcase
        if (plan.rd && !plan.rd_all) begin
          random_rewrite(plan);
          plan.rd_mispred = plan.rd_keep && (plan.rd_entry.mispred || $urandom_range(1));
        end
        plan.rd_backend = plan.rd && $urandom_range(1);
      end

      // final prediction, sometimes on the block the redirect rewrites
      if (f2_q.size() > 0 && f2_q[0].alloc_cycle + 2 <= cycle && $urandom_range(
              99
          ) < knobs.f2_pct && survives(
              plan, f2_q[0]
          )) begin
        plan.f2 = 1;
        plan.f2_entry = f2_q[0];
        random_f2(plan);
      end
      if (!plan.rd && plan.f2 && !pred_flush && $urandom_range(99) < knobs.rd_pct * 4) begin
        plan.rd = 1;
        plan.rd_keep = 1;
        plan.rd_entry = plan.f2_entry;
        random_rewrite(plan);
        plan.rd_mispred = 0;
        if (plan.commit && index_of(plan.commit_entry) > index_of(plan.rd_entry)) plan.commit = 0;
      end

      plan.alloc = alloc_on && !pred_flush && $urandom_range(99) < knobs.alloc_pct;
      if (plan.alloc) plan.alloc_entry = new_entry();

      if (hw_q.size() > 0 && hw_due[0] <= cycle && survives(plan, hw_q[0])) begin
        plan.hw = 1;
        plan.hw_entry = hw_q[0];
        plan.hw_way = $urandom_range(3);
      end
      if (pw_q.size() > 0 && pw_due[0] <= cycle && survives(plan, pw_q[0])) begin
        plan.pw = 1;
        plan.pw_entry = pw_q[0];
        plan.pw_slot_valid = $urandom_range(3);
        plan.pw_slot_off = $urandom;
        plan.pw_slot_cfi = $urandom;
        plan.pw_slot_rvc = $urandom_range(3);
        plan.pw_slot_target = {random_va(), random_va()};
        // a straddle write of the delivery stage, alone or beside the write-back of an
        // older block
        if ($urandom_range(3) == 0) begin
          plan.pw = 0;
          plan.sw = 1;
          plan.sw_entry = pw_q[0];
        end else if (pw_q.size() > 1 && pw_due[1] <= cycle && survives(plan, pw_q[1]) &&
                     $urandom_range(2) == 0) begin
          plan.sw = 1;
          plan.sw_entry = pw_q[1];
        end
        plan.sw_cfi = $urandom;
        plan.sw_target = random_va();
      end

      plan.fq_ready = !plan.rd && $urandom_range(99) < knobs.fq_pct;
      if (force_tr_ready) plan.tr_ready = tr_ready_value;
      else begin
        if (tr_stall > 0) tr_stall--;
        else if ($urandom_range(999) < knobs.stall_pct * 10) tr_stall = $urandom_range(60);
        plan.tr_ready = tr_stall == 0 && $urandom_range(99) < knobs.tr_pct;
      end
      plan.pred_flush = pred_flush;

      // lookups of entries nobody writes this cycle
      if (q.size() > 0) begin
        plan.lk_entry = q[$urandom_range(q.size()-1)];
        plan.pe_entry = q[$urandom_range(q.size()-1)];
        plan.de_entry = q[$urandom_range(q.size()-1)];
      end
      return plan;
    endfunction

    task drive(ftq_plan plan);
      vif.alloc_valid <= plan.alloc;
      if (plan.alloc) begin
        vif.alloc_start_pc <= plan.alloc_entry.start_pc;
        vif.alloc_va_bad <= plan.alloc_entry.va_bad;
        vif.alloc_va_ovf <= plan.alloc_entry.va_ovf;
        vif.alloc_end <= plan.alloc_entry.a_end;
        vif.alloc_taken <= plan.alloc_entry.a_taken;
        vif.alloc_target <= plan.alloc_entry.a_target;
        vif.alloc_way_valid <= plan.alloc_entry.a_way_valid;
        vif.alloc_way <= plan.alloc_entry.a_way;
      end
      vif.f2_valid <= plan.f2;
      if (plan.f2) begin
        vif.f2_ptr <= plan.f2_entry.ptr;
        vif.f2_end <= plan.f2_end;
        vif.f2_taken <= plan.f2_taken;
        vif.f2_target <= plan.f2_target;
        vif.f2_cfi <= plan.f2_cfi;
        vif.f2_hcnt <= plan.f2_hcnt;
        vif.f2_hbits <= plan.f2_hbits;
        vif.f2_slot_valid <= plan.f2_slot_valid;
        vif.f2_slot_off <= plan.f2_slot_off;
        vif.f2_slot_cfi <= plan.f2_slot_cfi;
        vif.f2_meta <= plan.f2_meta;
      end
      vif.rd_valid <= plan.rd;
      vif.rd_all <= plan.rd_all;
      vif.rd_keep <= plan.rd_keep;
      vif.rd_flush_self <= plan.rd && plan.rd_backend;
      vif.rd_ptr <= plan.rd && !plan.rd_all ? plan.rd_entry.ptr : '0;
      vif.rd_end <= plan.rd_end;
      vif.rd_taken <= plan.rd_taken;
      vif.rd_target <= plan.rd_target;
      vif.rd_cfi <= plan.rd_cfi;
      vif.rd_hcnt <= plan.rd_hcnt;
      vif.rd_hbits <= plan.rd_hbits;
      vif.rd_mispred <= plan.rd_mispred;
      vif.pw_valid <= plan.pw;
      if (plan.pw) begin
        vif.pw_ptr <= plan.pw_entry.ptr;
        vif.pw_slot_valid <= plan.pw_slot_valid;
        vif.pw_slot_off <= plan.pw_slot_off;
        vif.pw_slot_cfi <= plan.pw_slot_cfi;
        vif.pw_slot_rvc <= plan.pw_slot_rvc;
        vif.pw_slot_target <= plan.pw_slot_target;
      end
      vif.sw_valid <= plan.sw;
      if (plan.sw) begin
        vif.sw_ptr <= plan.sw_entry.ptr;
        vif.sw_cfi <= plan.sw_cfi;
        vif.sw_target <= plan.sw_target;
      end
      vif.hw_valid <= plan.hw;
      if (plan.hw) begin
        vif.hw_ptr <= plan.hw_entry.ptr;
        vif.hw_way <= plan.hw_way;
      end
      vif.be_commit_valid <= plan.commit;
      vif.be_commit_ptr <= plan.commit ? plan.commit_entry.ptr : '0;
      vif.fq_ready <= plan.fq_ready;
      vif.tr_ready <= plan.tr_ready;
      vif.pred_flush <= plan.pred_flush;
      vif.lk_ptr <= plan.lk_entry != null ? plan.lk_entry.ptr : '0;
      vif.pe_ptr <= plan.pe_entry != null ? plan.pe_entry.ptr : '0;
      vif.de_ptr <= plan.de_entry != null ? plan.de_entry.ptr : '0;
    endtask

    function bit written_now(ftq_plan plan, ftq_entry entry);
      return (plan.f2 && plan.f2_entry == entry) || (plan.rd && !plan.rd_all && plan.rd_entry == entry);
    endfunction

    function void check_final_read(string name, ftq_entry entry, logic is_final,
                                   logic [3:0] block_end, logic taken, logic [VaW-1:0] target,
                                   logic [2:0] cfi);
      checks++;
      if (is_final !== entry.final_done) begin
        error($sformatf(
              "%s_final of %s is %b, model %b", name, ptr_str(entry.ptr), is_final, entry.final_done
              ));
        return;
      end
      if (!entry.final_done) return;
      if (block_end !== entry.block_end || taken !== entry.taken || target !== entry.target ||
          cfi !== entry.cfi)
        error($sformatf(
              "%s of %s: end %0d taken %b target %h kind %0d, model %0d %b %h %0d",
              name,
              ptr_str(
                  entry.ptr
              ),
              block_end,
              taken,
              target,
              cfi,
              entry.block_end,
              entry.taken,
              entry.target,
              entry.cfi
              ));
    endfunction

    function bit bits_match(logic [1:0] seen, bit [1:0] expected, bit [1:0] count);
      for (int i = 0; i < count; i++) if (seen[i] !== expected[i]) return 0;
      return 1;
    endfunction

    function void check_training(ftq_entry entry);
      ftq_entry next;
      int at;
      checks++;
      if (vif.tr_start_pc !== entry.start_pc || vif.tr_end !== entry.block_end ||
          vif.tr_taken !== entry.taken || vif.tr_target !== entry.target ||
          vif.tr_cfi !== entry.cfi || vif.tr_mispred !== entry.mispred)
        error($sformatf(
              "training of %s: pc %h end %0d taken %b target %h kind %0d mispred %b, model %h %0d %b %h %0d %b",
              ptr_str(
                  entry.ptr
              ),
              vif.tr_start_pc,
              vif.tr_end,
              vif.tr_taken,
              vif.tr_target,
              vif.tr_cfi,
              vif.tr_mispred,
              entry.start_pc,
              entry.block_end,
              entry.taken,
              entry.target,
              entry.cfi,
              entry.mispred
              ));
      for (int k = 0; k < Slots; k++) begin
        if (vif.tr_slot_valid[k] !== entry.slot_valid[k] ||
            (entry.slot_valid[k] && (vif.tr_slot_off[4*k+:4] !== entry.slot_off[4*k+:4] ||
                                     vif.tr_slot_cfi[3*k+:3] !== entry.slot_cfi[3*k+:3])))
          error($sformatf("training of %s: F2 slot %0d differs", ptr_str(entry.ptr), k));
        if (vif.tr_pd_valid[k] !== entry.pd_valid[k] ||
            (entry.pd_valid[k] && (vif.tr_pd_off[4*k+:4] !== entry.pd_off[4*k+:4] ||
                                   vif.tr_pd_cfi[3*k+:3] !== entry.pd_cfi[3*k+:3] ||
                                   vif.tr_pd_rvc[k] !== entry.pd_rvc[k])))
          error($sformatf("training of %s: predecoded slot %0d differs", ptr_str(entry.ptr), k));
        if (entry.pd_valid[k] && (entry.pd_cfi[3*k+:3] == `HF_CFI_BR ||
                                  entry.pd_cfi[3*k+:3] == `HF_CFI_JAL ||
                                  entry.pd_cfi[3*k+:3] == `HF_CFI_CALL) &&
            vif.tr_pd_target[VaW*k+:VaW] !== entry.pd_target[VaW*k+:VaW])
          error($sformatf("training of %s: predecoded target %0d differs", ptr_str(entry.ptr), k));
      end
      if (vif.tr_way_valid !== entry.hw_seen || (entry.hw_seen && vif.tr_way !== entry.hw_way))
        error($sformatf(
              "training of %s: way %b/%0d, model %b/%0d",
              ptr_str(
                  entry.ptr
              ),
              vif.tr_way_valid,
              vif.tr_way,
              entry.hw_seen,
              entry.hw_way
              ));
      if (vif.tr_meta !== entry.meta)
        error($sformatf("training of %s: metadata differs from the F2 write", ptr_str(entry.ptr)));
      // the next block's way may be unknown, but if given it must be the block that follows
      if (vif.tr_next_way_valid === 1'b1) begin
        at   = index_of(entry);
        next = at + 1 < q.size() ? q[at+1] : null;
        if (next == null || !next.hw_seen || next.hw_way !== vif.tr_next_way)
          error($sformatf(
                "training of %s: next way %0d, model %s",
                ptr_str(
                    entry.ptr
                ),
                vif.tr_next_way,
                next == null || !next.hw_seen ? "unknown" : $sformatf(
                    "%0d", next.hw_way
                )
                ));
      end
    endfunction

    task tick(ftq_plan plan = null);
      ftq_entry expect_fq;
      ftq_entry candidate;
      ftq_entry entry;
      ptr_t expect_alloc_ptr;
      bit bypass;
      bit full;
      bit reserve_open;
      bit alloc_done;
      int named;

      if (plan == null) plan = forced != null ? forced : random_plan();
      forced = null;
      drive(plan);
      #2;

      // pointer the allocation gets after a redirect of the same cycle
      expect_alloc_ptr = enq_ptr;
      if (plan.rd) begin
        if (plan.rd_all) begin
          entry = oldest_uncommitted();
          if (entry != null) expect_alloc_ptr = entry.ptr;
        end else expect_alloc_ptr = plan.rd_keep ? ptr_inc(plan.rd_entry.ptr) : plan.rd_entry.ptr;
      end
      reserve_open = plan.rd ? plan.rd_backend : reserve_valid &&
          (enq_ptr == reserve_first || enq_ptr == ptr_inc(reserve_first));
      full = live_count() >= (reserve_open ? FtqDepth : FtqDepth - 2);
      if (vif.alloc_ready === 1'b1 && full && !plan.rd)
        error($sformatf("alloc_ready high with %0d entries held", live_count()));
      if (vif.alloc_ready !== 1'b1 && !full && !plan.pred_flush) alloc_starved++;
      else alloc_starved = 0;
      if (alloc_starved > 2)
        error($sformatf(
              "alloc_ready low for %0d cycles with %0d entries held", alloc_starved, live_count()));
      alloc_done = plan.alloc && vif.alloc_ready === 1'b1;
      if (alloc_done && vif.alloc_ptr !== expect_alloc_ptr)
        error($sformatf("alloc_ptr %s, model %s", ptr_str(vif.alloc_ptr), ptr_str(expect_alloc_ptr)
              ));

      // fetch queue, with the bypass of an allocation into an empty queue
      if (!plan.rd) begin
        expect_fq = first_undelivered();
        bypass = expect_fq == null && alloc_done;
        checks++;
        if (expect_fq == null && !bypass) begin
          if (vif.fq_valid !== 1'b0) error("fq_valid with no block to fetch");
        end else if (vif.fq_valid !== 1'b1) begin
          error($sformatf(
                "fq_valid low, model has %s",
                bypass ? "an allocation to bypass" : $sformatf(
                    "block %s", ptr_str(expect_fq.ptr)
                )
                ));
        end else if (bypass) begin
          if (vif.fq_ptr !== expect_alloc_ptr || vif.fq_start_pc !== plan.alloc_entry.start_pc ||
              vif.fq_va_bad !== plan.alloc_entry.va_bad || vif.fq_end !== plan.alloc_entry.a_end ||
              vif.fq_taken !== plan.alloc_entry.a_taken ||
              vif.fq_target !== plan.alloc_entry.a_target ||
              vif.fq_way_valid !== plan.alloc_entry.a_way_valid ||
              (plan.alloc_entry.a_way_valid && vif.fq_way !== plan.alloc_entry.a_way))
            error($sformatf(
                  "bypass presents %s pc %h, model %s pc %h",
                  ptr_str(
                      vif.fq_ptr
                  ),
                  vif.fq_start_pc,
                  ptr_str(
                      expect_alloc_ptr
                  ),
                  plan.alloc_entry.start_pc
                  ));
        end else begin
          bit as_alloc = vif.fq_end === expect_fq.a_end && vif.fq_taken === expect_fq.a_taken &&
              vif.fq_target === expect_fq.a_target;
          bit as_final = expect_fq.final_done && vif.fq_end === expect_fq.block_end &&
              vif.fq_taken === expect_fq.taken && vif.fq_target === expect_fq.target;
          if (vif.fq_ptr !== expect_fq.ptr || vif.fq_start_pc !== expect_fq.start_pc ||
              vif.fq_va_bad !== expect_fq.va_bad ||
              vif.va_ovf[expect_fq.ptr[`HF_FTQ_IDX_W-1:0]] !== expect_fq.va_ovf ||
              vif.fq_way_valid !== expect_fq.a_way_valid ||
              (expect_fq.a_way_valid && vif.fq_way !== expect_fq.a_way) || !(as_alloc || as_final))
            error($sformatf(
                  "fetch presents %s pc %h end %0d, model %s pc %h end %0d",
                  ptr_str(
                      vif.fq_ptr
                  ),
                  vif.fq_start_pc,
                  vif.fq_end,
                  ptr_str(
                      expect_fq.ptr
                  ),
                  expect_fq.start_pc,
                  expect_fq.a_end
                  ));
        end
      end

      // lookups
      if (plan.lk_entry != null && !written_now(plan, plan.lk_entry)) begin
        checks++;
        if (vif.lk_start_pc !== plan.lk_entry.start_pc)
          error($sformatf(
                "lk_start_pc of %s is %h, model %h",
                ptr_str(
                    plan.lk_entry.ptr
                ),
                vif.lk_start_pc,
                plan.lk_entry.start_pc
                ));
        if (plan.lk_entry.final_done)
          for (int k = 0; k < Slots; k++)
          if (vif.lk_slot_valid[k] !== plan.lk_entry.slot_valid[k] ||
                (plan.lk_entry.slot_valid[k] &&
                 (vif.lk_slot_off[4*k+:4] !== plan.lk_entry.slot_off[4*k+:4] ||
                  vif.lk_slot_cfi[3*k+:3] !== plan.lk_entry.slot_cfi[3*k+:3])))
            error($sformatf("lk slot %0d of %s differs", k, ptr_str(plan.lk_entry.ptr)));
      end
      if (plan.pe_entry != null && !written_now(plan, plan.pe_entry))
        check_final_read("pe", plan.pe_entry, vif.pe_final, vif.pe_end, vif.pe_taken, vif.pe_target,
                         vif.pe_cfi);
      if (plan.de_entry != null && !written_now(plan, plan.de_entry))
        check_final_read("de", plan.de_entry, vif.de_final, vif.de_end, vif.de_taken, vif.de_target,
                         vif.de_cfi);

      // commit sees a rewrite of the same cycle
      if (plan.commit) begin
        bit [3:0] block_end = plan.commit_entry.block_end;
        bit taken = plan.commit_entry.taken;
        bit [2:0] cfi = plan.commit_entry.cfi;
        bit [1:0] hcnt = plan.commit_entry.hcnt;
        bit [1:0] hbits = plan.commit_entry.hbits;
        bit mispred = plan.commit_entry.mispred;
        va_t base = plan.commit_entry.window_base();
        if (plan.rd && !plan.rd_all && plan.rd_keep && plan.rd_entry == plan.commit_entry) begin
          block_end = plan.rd_end;
          taken = plan.rd_taken;
          cfi = plan.rd_cfi;
          hcnt = plan.rd_hcnt;
          hbits = plan.rd_hbits;
          mispred = mispred || plan.rd_mispred;
        end
        checks++;
        if (vif.cm_valid !== 1'b1 || vif.cm_ptr !== plan.commit_entry.ptr)
          error($sformatf(
                "commit of %s: cm_valid %b cm_ptr %s",
                ptr_str(
                    plan.commit_entry.ptr
                ),
                vif.cm_valid,
                ptr_str(
                    vif.cm_ptr
                )
                ));
        else if (vif.cm_hcnt !== hcnt || !bits_match(
                vif.cm_hbits, hbits, hcnt
            ) || vif.cm_taken !== taken || vif.cm_cfi !== cfi || vif.cm_mispred !== mispred ||
                vif.cm_exit_pc !== base + 2 * block_end ||
                vif.cm_ret_addr !== base + 2 * (block_end + 1))
          error($sformatf(
                "commit of %s: bits %0d/%b taken %b kind %0d mispred %b exit %h ret %h, model %0d/%b %b %0d %b %h %h",
                ptr_str(
                    plan.commit_entry.ptr
                ),
                vif.cm_hcnt,
                vif.cm_hbits,
                vif.cm_taken,
                vif.cm_cfi,
                vif.cm_mispred,
                vif.cm_exit_pc,
                vif.cm_ret_addr,
                hcnt,
                hbits,
                taken,
                cfi,
                mispred,
                base + 2 * block_end,
                base + 2 * (block_end + 1)
                ));
        ev_commit_expected++;
        ev_cond_expected += hcnt;
      end else if (vif.cm_valid !== 1'b0) error("cm_valid without a commit");

      // training
      candidate = train_candidate();
      if (plan.pred_flush) begin
        if (vif.tr_valid !== 1'b0) error("tr_valid during a predictor flush");
      end else if (vif.tr_valid === 1'b1) begin
        if (candidate == null)
          error($sformatf("tr_valid for %s with nothing committed to train", ptr_str(vif.tr_ptr)));
        else if (vif.tr_ptr !== candidate.ptr)
          error($sformatf(
                "training presents %s, model %s", ptr_str(vif.tr_ptr), ptr_str(candidate.ptr)));
        else check_training(candidate);
      end else if (vif.tr_valid !== 1'b0) error("tr_valid unknown");
      if (candidate != null && vif.tr_valid !== 1'b1 && !plan.pred_flush) tr_starved++;
      else tr_starved = 0;
      if (tr_starved > 8)
        error($sformatf(
              "%s committed and not presented for %0d cycles", ptr_str(candidate.ptr), tr_starved));

      if (vif.events[`HF_EVQ_COMMIT] === 1'b1) ev_commit_seen++;
      if (vif.events[`HF_EVQ_COND0] === 1'b1) ev_cond_seen++;
      if (vif.events[`HF_EVQ_COND1] === 1'b1) ev_cond_seen++;

      if (trace)
        $display(
            "[%0d] alloc %b/%b %s f2 %b %s rd %b all %b keep %b %s cm %b %s fq %b/%b %s tr %b/%b %s held %0d",
            cycle,
            plan.alloc,
            vif.alloc_ready,
            ptr_str(
                vif.alloc_ptr
            ),
            plan.f2,
            plan.f2 ? ptr_str(
                plan.f2_entry.ptr
            ) : "-",
            plan.rd,
            plan.rd_all,
            plan.rd_keep,
            plan.rd && !plan.rd_all ? ptr_str(
                plan.rd_entry.ptr
            ) : "-",
            plan.commit,
            plan.commit ? ptr_str(
                plan.commit_entry.ptr
            ) : "-",
            vif.fq_valid,
            plan.fq_ready,
            ptr_str(
                vif.fq_ptr
            ),
            vif.tr_valid,
            plan.tr_ready,
            ptr_str(
                vif.tr_ptr
            ),
            q.size()
        );

      // model update: redirect, F2 write, allocation, delivery, fetch writes, commit, training
      if (vif.tr_valid === 1'b1 && plan.tr_ready && !plan.pred_flush && candidate != null &&
          vif.tr_ptr === candidate.ptr) begin
        if (reserve_valid && candidate.ptr == reserve_first) reserve_valid = 0;
        void'(q.pop_front());
        counts["trained"]++;
      end
      if (plan.pred_flush) reserve_valid = 0;
      if (plan.rd && plan.rd_backend) begin
        reserve_valid = 1;
        reserve_first = expect_alloc_ptr;
      end
      if (plan.rd) begin
        counts[plan.rd_all?"rd_all" : plan.rd_keep?"rd_keep" : "rd_drop"]++;
        if (plan.rd_all) begin
          while (q.size() > 0 && !q[$].committed) void'(q.pop_back());
          enq_ptr = expect_alloc_ptr;
        end else begin
          named = index_of(plan.rd_entry);
          while (q.size() > named + (plan.rd_keep ? 1 : 0)) void'(q.pop_back());
          if (plan.rd_keep) begin
            plan.rd_entry.rewrite(plan.rd_end, plan.rd_taken, plan.rd_target, plan.rd_cfi,
                                  plan.rd_hcnt, plan.rd_hbits);
            plan.rd_entry.mispred |= plan.rd_mispred;
          end
          enq_ptr = expect_alloc_ptr;
        end
        foreach (f2_q[i]) if (index_of(f2_q[i]) < 0) f2_q[i] = null;
        foreach (hw_q[i]) if (index_of(hw_q[i]) < 0) hw_q[i] = null;
        foreach (pw_q[i]) if (index_of(pw_q[i]) < 0) pw_q[i] = null;
      end
      if (plan.f2) begin
        entry = plan.f2_entry;
        if (!(plan.rd && !plan.rd_all && plan.rd_keep && plan.rd_entry == entry))
          entry.rewrite(plan.f2_end, plan.f2_taken, plan.f2_target, plan.f2_cfi, plan.f2_hcnt,
                        plan.f2_hbits);
        entry.final_done = 1;
        entry.slot_valid = plan.f2_slot_valid;
        entry.slot_off = plan.f2_slot_off;
        entry.slot_cfi = plan.f2_slot_cfi;
        entry.meta = plan.f2_meta;
        if (f2_q.size() > 0 && f2_q[0] == entry) void'(f2_q.pop_front());
        counts["f2"]++;
      end
      if (alloc_done) begin
        if (live_count() >= FtqDepth - 2) counts["reserve"]++;
        entry = plan.alloc_entry;
        entry.ptr = expect_alloc_ptr;
        entry.alloc_cycle = cycle;
        q.push_back(entry);
        f2_q.push_back(entry);
        enq_ptr = ptr_inc(expect_alloc_ptr);
        counts["alloc"]++;
      end
      if (!plan.rd && plan.fq_ready && vif.fq_valid === 1'b1) begin
        entry = bypass ? plan.alloc_entry : expect_fq;
        if (entry != null) begin
          entry.delivered = 1;
          entry.delivered_cycle = cycle;
          hw_q.push_back(entry);
          hw_due.push_back(cycle + 1 + $urandom_range(3));
          pw_q.push_back(entry);
          pw_due.push_back(cycle + 2 + $urandom_range(5));
          if (bypass) counts["bypass"]++;
        end
      end
      if (plan.hw) begin
        plan.hw_entry.hw_seen = 1;
        plan.hw_entry.hw_way = plan.hw_way;
        hw_q[0] = null;
      end
      if (plan.pw) begin
        plan.pw_entry.pd_seen = 1;
        plan.pw_entry.pd_valid = plan.pw_slot_valid;
        plan.pw_entry.pd_off = plan.pw_slot_off;
        plan.pw_entry.pd_cfi = plan.pw_slot_cfi;
        plan.pw_entry.pd_rvc = plan.pw_slot_rvc;
        plan.pw_entry.pd_target = plan.pw_slot_target;
        pw_q[0] = null;
      end
      if (plan.sw) begin
        plan.sw_entry.pd_seen = 1;
        plan.sw_entry.pd_valid = 2'b01;
        plan.sw_entry.pd_off = '0;
        plan.sw_entry.pd_cfi = {3'd0, plan.sw_cfi};
        plan.sw_entry.pd_rvc = 2'b01;
        plan.sw_entry.pd_target[VaW-1:0] = plan.sw_target;
        foreach (pw_q[i]) if (pw_q[i] == plan.sw_entry) pw_q[i] = null;
        counts["sw"]++;
      end
      while (f2_q.size() > 0 && f2_q[0] == null) void'(f2_q.pop_front());
      while (hw_q.size() > 0 && hw_q[0] == null) begin
        void'(hw_q.pop_front());
        void'(hw_due.pop_front());
      end
      while (pw_q.size() > 0 && pw_q[0] == null) begin
        void'(pw_q.pop_front());
        void'(pw_due.pop_front());
      end
      for (int i = f2_q.size() - 1; i >= 0; i--) if (f2_q[i] == null) f2_q.delete(i);
      for (int i = hw_q.size() - 1; i >= 0; i--)
        if (hw_q[i] == null) begin
          hw_q.delete(i);
          hw_due.delete(i);
        end
      for (int i = pw_q.size() - 1; i >= 0; i--)
        if (pw_q[i] == null) begin
          pw_q.delete(i);
          pw_due.delete(i);
        end
      if (plan.commit) begin
        plan.commit_entry.committed = 1;
        plan.commit_entry.commit_cycle = cycle;
        counts["commit"]++;
      end
      if (plan.pred_flush) while (q.size() > 0 && q[0].committed) void'(q.pop_front());

      @(negedge vif.clk);
      cycle++;
      if (cycle > watchdog_limit) begin
        $display("FAIL ftq watchdog");
        $fatal(1, "ftq testbench watchdog");
      end
    endtask

    task run(int cycles);
      repeat (cycles) tick();
    endtask

    // stop new work and let every block commit and train
    task drain(int limit = 3000);
      bit saved_alloc = alloc_on;
      alloc_on = 0;
      repeat (limit) begin
        if (q.size() == 0 && f2_q.size() == 0) break;
        tick();
      end
      if (q.size() != 0) error($sformatf("drain left %0d entries", q.size()));
      repeat (4) tick();
      alloc_on = saved_alloc;
    endtask

    function void check_events(string name);
      checks++;
      if (ev_commit_seen != ev_commit_expected || ev_cond_seen != ev_cond_expected)
        error($sformatf(
              "%s: events count %0d commits and %0d branches, model %0d and %0d",
              name,
              ev_commit_seen,
              ev_cond_seen,
              ev_commit_expected,
              ev_cond_expected
              ));
    endfunction
  endclass
endpackage

module tb_ftq;
  import hf_tlm_pkg::*;
  import tb_ftq_pkg::*;

  logic clk = 0;
  always #5 clk = !clk;

  tb_ftq_if bus (.clk(clk));

  hf_ftq dut (
      .clk(clk),
      .rst_n(bus.rst_n),
      .alloc_valid(bus.alloc_valid),
      .alloc_ready(bus.alloc_ready),
      .alloc_ptr(bus.alloc_ptr),
      .alloc_start_pc(bus.alloc_start_pc),
      .alloc_va_bad(bus.alloc_va_bad),
      .alloc_va_ovf(bus.alloc_va_ovf),
      .alloc_end(bus.alloc_end),
      .alloc_taken(bus.alloc_taken),
      .alloc_target(bus.alloc_target),
      .alloc_way_valid(bus.alloc_way_valid),
      .alloc_way(bus.alloc_way),
      .f2_valid(bus.f2_valid),
      .f1_live(1'b0),
      .f1_ptr('0),
      .f2_ptr(bus.f2_ptr),
      .f2_end(bus.f2_end),
      .f2_taken(bus.f2_taken),
      .f2_target(bus.f2_target),
      .f2_cfi(bus.f2_cfi),
      .f2_hcnt(bus.f2_hcnt),
      .f2_hbits(bus.f2_hbits),
      .f2_slot_valid(bus.f2_slot_valid),
      .f2_slot_off(bus.f2_slot_off),
      .f2_slot_cfi(bus.f2_slot_cfi),
      .f2_meta(bus.f2_meta),
      .rd_valid(bus.rd_valid),
      .rd_all(bus.rd_all),
      .rd_keep(bus.rd_keep),
      .rd_flush_self(bus.rd_flush_self),
      .rd_ptr(bus.rd_ptr),
      .rd_end(bus.rd_end),
      .rd_taken(bus.rd_taken),
      .rd_target(bus.rd_target),
      .rd_cfi(bus.rd_cfi),
      .rd_hcnt(bus.rd_hcnt),
      .rd_hbits(bus.rd_hbits),
      .rd_mispred(bus.rd_mispred),
      .lk_ptr(bus.lk_ptr),
      .lk_start_pc(bus.lk_start_pc),
      .lk_slot_valid(bus.lk_slot_valid),
      .lk_slot_off(bus.lk_slot_off),
      .lk_slot_cfi(bus.lk_slot_cfi),
      .bl_ptr(bus.lk_ptr),
      .bl_start_pc(),
      .bl_slot_valid(),
      .bl_slot_off(),
      .bl_slot_cfi(),
      .bl_next_alloc(),
      .cm_hold_valid(1'b0),
      .cm_hold_ptr('0),
      .fq_valid(bus.fq_valid),
      .fq_ready(bus.fq_ready),
      .fq_ptr(bus.fq_ptr),
      .fq_start_pc(bus.fq_start_pc),
      .fq_va_bad(bus.fq_va_bad),
      .fq_end(bus.fq_end),
      .fq_taken(bus.fq_taken),
      .fq_target(bus.fq_target),
      .fq_way_valid(bus.fq_way_valid),
      .fq_way(bus.fq_way),
      .pe_ptr(bus.pe_ptr),
      .pe_final(bus.pe_final),
      .pe_end(bus.pe_end),
      .pe_taken(bus.pe_taken),
      .pe_target(bus.pe_target),
      .pe_cfi(bus.pe_cfi),
      .va_ovf(bus.va_ovf),
      .de_ptr(bus.de_ptr),
      .de_final(bus.de_final),
      .de_end(bus.de_end),
      .de_taken(bus.de_taken),
      .de_target(bus.de_target),
      .de_cfi(bus.de_cfi),
      .pw_valid(bus.pw_valid),
      .pw_ptr(bus.pw_ptr),
      .pw_slot_valid(bus.pw_slot_valid),
      .pw_slot_off(bus.pw_slot_off),
      .pw_slot_cfi(bus.pw_slot_cfi),
      .pw_slot_rvc(bus.pw_slot_rvc),
      .pw_slot_target(bus.pw_slot_target),
      .sw_valid(bus.sw_valid),
      .sw_ptr(bus.sw_ptr),
      .sw_cfi(bus.sw_cfi),
      .sw_target(bus.sw_target),
      .hw_valid(bus.hw_valid),
      .hw_ptr(bus.hw_ptr),
      .hw_way(bus.hw_way),
      .be_rd_valid(1'b0),
      .be_commit_valid(bus.be_commit_valid),
      .be_commit_ptr(bus.be_commit_ptr),
      .cm_valid(bus.cm_valid),
      .cm_ptr(bus.cm_ptr),
      .cm_hcnt(bus.cm_hcnt),
      .cm_hbits(bus.cm_hbits),
      .cm_taken(bus.cm_taken),
      .cm_cfi(bus.cm_cfi),
      .cm_exit_pc(bus.cm_exit_pc),
      .cm_ret_addr(bus.cm_ret_addr),
      .cm_mispred(bus.cm_mispred),
      .tr_valid(bus.tr_valid),
      .tr_ready(bus.tr_ready),
      .tr_ptr(bus.tr_ptr),
      .tr_start_pc(bus.tr_start_pc),
      .tr_end(bus.tr_end),
      .tr_taken(bus.tr_taken),
      .tr_target(bus.tr_target),
      .tr_cfi(bus.tr_cfi),
      .tr_mispred(bus.tr_mispred),
      .tr_slot_valid(bus.tr_slot_valid),
      .tr_slot_off(bus.tr_slot_off),
      .tr_slot_cfi(bus.tr_slot_cfi),
      .tr_pd_valid(bus.tr_pd_valid),
      .tr_pd_off(bus.tr_pd_off),
      .tr_pd_cfi(bus.tr_pd_cfi),
      .tr_pd_rvc(bus.tr_pd_rvc),
      .tr_pd_target(bus.tr_pd_target),
      .tr_way_valid(bus.tr_way_valid),
      .tr_way(bus.tr_way),
      .tr_next_way_valid(bus.tr_next_way_valid),
      .tr_next_way(bus.tr_next_way),
      .tr_meta(bus.tr_meta),
      .pred_flush(bus.pred_flush),
      .events(bus.events)
  );

  ftq_env env;
  int failed_tests;
  int passed_tests;

  task automatic finish_test(string name, int errors_before, int checks_before,
                             string problem = "");
    int mismatches = env.errors - errors_before;
    int checks = env.checks - checks_before;
    if (mismatches == 0 && checks > 0 && problem == "") begin
      passed_tests++;
      $display("PASS ftq.%s (%0d checks)", name, checks);
    end else begin
      failed_tests++;
      $display("FAIL ftq.%s: %0d mismatches in %0d checks %s", name, mismatches, checks, problem);
    end
  endtask

  task automatic calm_knobs();
    env.knobs.alloc_pct = 100;
    env.knobs.f2_pct = 100;
    env.knobs.fq_pct = 100;
    env.knobs.commit_pct = 100;
    env.knobs.tr_pct = 100;
    env.knobs.rd_pct = 0;
    env.knobs.stall_pct = 0;
    env.commit_on = 1;
    env.alloc_on = 1;
    env.force_tr_ready = 0;
  endtask

  // 46 blocks fill the queue, the 47th waits for a training to free an entry
  task automatic test_full();
    int errors_before = env.errors, checks_before = env.checks;
    string problem = "";
    int allocated;
    env.reset();
    calm_knobs();
    env.commit_on = 0;
    env.force_tr_ready = 1;
    env.tr_ready_value = 0;
    allocated = env.counts["alloc"];
    env.run(80);
    if (env.counts["alloc"] - allocated != FtqDepth - 2)
      problem = $sformatf(
          "%0d allocations into an empty queue with nothing freed", env.counts["alloc"] - allocated
      );
    env.commit_on = 1;
    env.run(30);
    if (env.q.size() != FtqDepth - 2) problem = {problem, " model did not stay full"};
    env.tr_ready_value = 1;
    env.run(40);
    env.force_tr_ready = 0;
    env.drain();
    env.check_events("full");
    finish_test("full", errors_before, checks_before, problem);
  endtask

  // Ordinary allocation stops at 46 blocks. A backend redirect that keeps the youngest block lets
  // the next two fill the queue to 48, with nothing committed or trained.
  task automatic fill_whole_queue(ref string problem);
    ftq_plan plan;
    env.commit_on = 0;
    env.force_tr_ready = 1;
    env.tr_ready_value = 0;
    env.run(120);
    if (env.q.size() != FtqDepth - 2 || !env.q[$].final_done) begin
      problem = {problem, " queue not filled to 46"};
      return;
    end
    plan = new();
    plan.rd = 1;
    plan.rd_keep = 1;
    plan.rd_backend = 1;
    plan.rd_entry = env.q[$];
    env.random_rewrite(plan);
    plan.alloc = 1;
    plan.alloc_entry = env.new_entry();
    env.tick(plan);
    env.run(40);
    if (env.q.size() != FtqDepth) problem = {problem, " queue not filled to 48"};
  endtask

  // A full queue whose 48 blocks have all been fetched and none committed, so enqueue and fetch
  // pointers are a whole queue ahead of commit; a restart, and then a flush that discards the
  // oldest uncommitted block, must pull fetch back to the commit pointer.
  task automatic test_full_restart();
    int errors_before = env.errors, checks_before = env.checks;
    string problem = "";
    ftq_plan plan;
    for (int round = 0; round < 2; round++) begin
      env.reset();
      calm_knobs();
      fill_whole_queue(problem);
      if (env.q.size() != FtqDepth || env.first_undelivered() != null)
        problem = {problem, $sformatf(" round %0d: queue not full and fetched", round)};
      plan = new();
      plan.rd = 1;
      plan.rd_all = round == 0;
      plan.rd_keep = 0;
      plan.rd_entry = round == 0 ? null : env.oldest_uncommitted();
      plan.tr_ready = 0;
      env.tick(plan);
      if (env.q.size() != 0) problem = {problem, $sformatf(" round %0d: model kept entries", round)};
      env.commit_on = 1;
      env.tr_ready_value = 1;
      env.run(200);
      env.force_tr_ready = 0;
      env.drain();
    end
    env.check_events("full_restart");
    finish_test("full_restart", errors_before, checks_before, problem);
  endtask

  // A backend redirect reaches the FTQ from its register a cycle after it arrives, and the
  // first block after it is allocated in that cycle even when the queue was full.
  task automatic test_full_backend();
    int errors_before = env.errors, checks_before = env.checks;
    string problem = "";
    ftq_plan plan;
    ftq_entry named;
    int allocated;
    env.reset();
    calm_knobs();
    fill_whole_queue(problem);
    named = null;
    foreach (env.q[i]) if (named == null && i >= 8 && env.q[i].final_done) named = env.q[i];
    if (named == null) problem = {problem, " no final block to redirect"};
    else begin
      plan = new();
      plan.rd = 1;
      plan.rd_keep = 1;
      plan.rd_backend = 1;
      plan.rd_entry = named;
      env.random_rewrite(plan);
      plan.rd_mispred = 1;
      plan.alloc = 1;
      plan.alloc_entry = env.new_entry();
      plan.tr_ready = 0;
      allocated = env.counts["alloc"];
      env.tick(plan);
      if (env.counts["alloc"] - allocated != 1)
        problem = {problem, " no allocation in the cycle the backend redirect rewinds a full queue"};
    end
    env.commit_on = 1;
    env.tr_ready_value = 1;
    env.run(100);
    env.force_tr_ready = 0;
    env.drain();
    env.check_events("full_backend");
    finish_test("full_backend", errors_before, checks_before, problem);
  endtask

  // A backend redirect into a queue that ordinary allocation has filled gets its first two blocks
  // in the broadcast cycle and the cycle after it, whatever the backend commits: naming the
  // second-youngest block with the oldest committed in the broadcast cycle, naming the youngest
  // block, which frees no entry, and naming the second-youngest with nothing committed. In the
  // last round an override of the first block discards the second, and the block that replaces
  // it is allocated in the cycle after the override.
  task automatic test_reserve();
    int errors_before = env.errors, checks_before = env.checks;
    string problem = "";
    ftq_plan plan;
    ftq_entry first;
    int allocated;
    for (int round = 0; round < 4; round++) begin
      env.reset();
      calm_knobs();
      env.commit_on = 0;
      env.force_tr_ready = 1;
      env.tr_ready_value = 0;
      env.run(120);
      if (env.q.size() < FtqDepth - 2 || !env.q[$].final_done || !env.q[$-1].final_done) begin
        problem = {problem, $sformatf(" round %0d: queue not filled", round)};
        continue;
      end
      plan = new();
      plan.rd = 1;
      plan.rd_keep = 1;
      plan.rd_backend = 1;
      plan.rd_entry = round == 1 || round == 3 ? env.q[$] : env.q[$-1];
      env.random_rewrite(plan);
      plan.alloc = 1;
      plan.alloc_entry = env.new_entry();
      plan.tr_ready = 0;
      if (round < 2) begin
        plan.commit = 1;
        plan.commit_entry = env.oldest_uncommitted();
      end
      allocated = env.counts["alloc"];
      env.tick(plan);
      first = env.q[$];
      plan = new();
      plan.alloc = 1;
      plan.alloc_entry = env.new_entry();
      plan.tr_ready = round != 3;
      env.tick(plan);
      if (env.counts["alloc"] - allocated != 2)
        problem = {problem, $sformatf(
            " round %0d: %0d of the two blocks after the redirect allocated in cycles 1 and 2",
            round, env.counts["alloc"] - allocated)};
      if (round == 3) begin
        plan = new();
        plan.alloc = 1;
        plan.alloc_entry = env.new_entry();
        if (env.f2_q.size() > 0 && env.f2_q[0] == first) begin
          plan.f2 = 1;
          plan.f2_entry = first;
          env.random_f2(plan);
        end else problem = {problem, " round 3: first block not waiting for F2"};
        env.tick(plan);
        plan = new();
        plan.rd = 1;
        plan.rd_keep = 1;
        plan.rd_entry = first;
        env.random_rewrite(plan);
        plan.alloc = 1;
        plan.alloc_entry = env.new_entry();
        env.tick(plan);
        plan = new();
        plan.alloc = 1;
        plan.alloc_entry = env.new_entry();
        env.tick(plan);
        if (env.counts["alloc"] - allocated != 3)
          problem = {problem, " round 3: no block in place of the second after the override"};
      end
      env.commit_on = 1;
      env.tr_ready_value = 1;
      env.run(100);
      env.force_tr_ready = 0;
      env.drain();
    end
    finish_test("reserve", errors_before, checks_before, problem);
  endtask

  // an allocation into an empty queue reaches fetch in its own cycle
  task automatic test_bypass();
    int errors_before = env.errors, checks_before = env.checks;
    string problem = "";
    int bypassed = env.counts["bypass"];
    env.reset();
    calm_knobs();
    env.knobs.alloc_pct = 30;
    env.run(200);
    env.drain();
    if (env.counts["bypass"] - bypassed < 10)
      problem = $sformatf("only %0d bypassed blocks", env.counts["bypass"] - bypassed);
    env.check_events("bypass");
    finish_test("bypass", errors_before, checks_before, problem);
  endtask

  // a redirect rewrites the block that commits in the same cycle
  task automatic test_commit_redirect();
    int errors_before = env.errors, checks_before = env.checks;
    string problem = "";
    int hits = 0;
    env.reset();
    calm_knobs();
    env.knobs.alloc_pct  = 60;
    env.knobs.commit_pct = 50;
    repeat (300) begin
      ftq_plan plan = env.random_plan();
      if (plan.commit && !plan.rd) begin
        plan.rd = 1;
        plan.rd_keep = 1;
        plan.rd_entry = plan.commit_entry;
        env.random_rewrite(plan);
        plan.rd_mispred = 1;
        plan.fq_ready   = 0;
        if (plan.f2 && !env.survives(plan, plan.f2_entry)) plan.f2 = 0;
        if (plan.hw && !env.survives(plan, plan.hw_entry)) plan.hw = 0;
        if (plan.pw && !env.survives(plan, plan.pw_entry)) plan.pw = 0;
        hits++;
      end
      env.tick(plan);
    end
    env.drain();
    if (hits < 10) problem = $sformatf("only %0d commits met a redirect", hits);
    env.check_events("commit_redirect");
    finish_test("commit_redirect", errors_before, checks_before, problem);
  endtask

  // training held off for a long time, then released
  task automatic test_train_backpressure();
    int errors_before = env.errors, checks_before = env.checks;
    env.reset();
    calm_knobs();
    env.knobs.alloc_pct = 50;
    env.force_tr_ready  = 1;
    env.tr_ready_value  = 0;
    env.run(150);
    repeat (200) begin
      env.tr_ready_value = $urandom_range(3) == 0;
      env.tick();
    end
    env.force_tr_ready = 0;
    env.drain();
    env.check_events("train_backpressure");
    finish_test("train_backpressure", errors_before, checks_before);
  endtask

  // committed blocks are dropped untrained while the predictors flush
  task automatic test_pred_flush();
    int errors_before = env.errors, checks_before = env.checks;
    string   problem = "";
    ftq_plan plan;
    env.reset();
    calm_knobs();
    env.force_tr_ready = 1;
    env.tr_ready_value = 0;
    env.run(60);
    env.alloc_on = 0;
    // the flush redirect discards everything uncommitted
    plan = new();
    plan.rd = 1;
    plan.rd_all = 1;
    plan.tr_ready = 0;
    env.tick(plan);
    if (env.q.size() == 0) problem = "nothing committed before the flush";
    env.pred_flush = 1;
    env.run(100);
    env.pred_flush = 0;
    if (env.q.size() != 0) problem = {problem, " model kept entries"};
    env.alloc_on = 1;
    env.tr_ready_value = 1;
    env.run(100);
    env.force_tr_ready = 0;
    env.drain();
    finish_test("pred_flush", errors_before, checks_before, problem);
  endtask

  task automatic test_random(string name, int seed, int cycles, bit reset_midway);
    int errors_before = env.errors, checks_before = env.checks;
    void'($urandom(seed));
    if (!env.knobs.randomize()) $fatal(1, "knob randomization failed");
    env.reset();
    env.commit_on = 1;
    env.alloc_on = 1;
    env.force_tr_ready = 0;
    env.counts.delete();
    for (int n = 0; n < cycles; n++) begin
      env.tick();
      // reset under traffic
      if (reset_midway && n == cycles / 2) env.reset(2);
    end
    env.drain();
    env.check_events(name);
    $display(
        "ftq.%s: alloc %0d%% fq %0d%% commit %0d%% tr %0d%% rd %0d%%; %0d alloc, %0d bypass, %0d f2, %0d keep, %0d drop, %0d all, %0d straddle, %0d commit, %0d trained, %0d from the reserve",
        name, env.knobs.alloc_pct, env.knobs.fq_pct, env.knobs.commit_pct, env.knobs.tr_pct,
        env.knobs.rd_pct, env.counts["alloc"], env.counts["bypass"], env.counts["f2"],
        env.counts["rd_keep"], env.counts["rd_drop"], env.counts["rd_all"], env.counts["sw"],
        env.counts["commit"], env.counts["trained"], env.counts["reserve"]);
    finish_test(name, errors_before, checks_before);
  endtask

  initial begin
    string only;
    int seed = 1;
    void'($value$plusargs("seed=%d", seed));
    if (!$value$plusargs("only=%s", only)) only = "";
    void'($urandom(seed));
    env = new(bus);
    env.watchdog_limit = 400000;
    env.trace = $test$plusargs("trace");
    bus.rst_n = 0;
    env.idle_inputs();

    if (only == "" || only == "full") test_full();
    if (only == "" || only == "full_restart") test_full_restart();
    if (only == "" || only == "full_backend") test_full_backend();
    if (only == "" || only == "reserve") test_reserve();
    if (only == "" || only == "bypass") test_bypass();
    if (only == "" || only == "commit_redirect") test_commit_redirect();
    if (only == "" || only == "train_backpressure") test_train_backpressure();
    if (only == "" || only == "pred_flush") test_pred_flush();
    if (only == "" || only == "random_a") test_random("random_a", seed * 13 + 1, 20000, 0);
    if (only == "" || only == "random_b") test_random("random_b", seed * 13 + 2, 20000, 1);

    if (failed_tests != 0) begin
      $display("FAIL ftq: %0d of %0d tests failed", failed_tests, failed_tests + passed_tests);
      $fatal(1, "ftq tests failed");
    end
    $display("PASS ftq: %0d tests", passed_tests);
    $finish;
  end

endmodule
