package amu_exec_tb_pkg;
  import amu_pkg::*;

  `include "amu_tb_fp.svh"

  localparam int STREAM_OPS = 4000;
  localparam int SETTLE = 2;
  localparam int WRITE_DELAY = 5;  // issue cycle to E5
  localparam int FILL_BURST = 4;  // fills issued back to back
  localparam int FADD_HOLD = 2;  // cycles after an FP add in which its lanes take no op

  // TESTBENCH TYPES
  // The position counts the op's own size within its word: a half for 4
  // bytes, a lane for 2 bytes.
  typedef struct {
    bit          fill;
    int          fill_idx;
    bit          from_table;
    int          slot;
    int          word;
    int          position;
    amu_size_e   size;
    amu_opcode_e opcode;
    amu_status_e status;
    data_t       operand;
    data_t       compare;
  } op_t;

  typedef struct {
    slot_t           slot;
    line_lane_mask_t lanes;
    line_data_t      data;
  } write_t;

  typedef struct {
    int slot;
    bit learn;
  } victim_job_t;

  typedef victim_job_t victim_queue_t[$];
  typedef int slot_list_t[$];

  typedef struct {
    int         slot;
    bit         learn;
    line_data_t data;
  } victim_expect_t;

  typedef enum int {
    E1_EMPTY,
    E1_READ,
    E1_FILL,
    E1_ERROR
  } e1_kind_e;

  typedef struct {
    int ops;
    int cpl;
    int evt;
    int writes;
    int no_write;
    int releases;
    int victims;
    int grants_free;
    int grants_busy;
    int refusals;
    int cmp_fail;
    int errors;
    int fills;
    int fills_no_write;
    int mixed_sources;
    int spacing[7];
    int fadd;
    int fadd_bf16;
    int fadd_fill;
    int after_fadd;        // op on an FP add's lane right after its hold
    int beside_fadd_lane;  // op on another lane of the word one cycle after an FP add
    int beside_fadd_word;  // op on another word of the line one cycle after an FP add
  } counters_t;

  class amu_exec_env;
    virtual amu_exec_tb_if vif;

    // REFERENCE STATE
    // The line store model takes each op in issue order at issue time, so every
    // expectation is the sequential result whatever the pipeline does.
    line_data_t            model_line[int];
    int                    last_issue[int];
    int                    fill_done_at[int];
    int                    lane_written_at[int];
    int                    fadd_issued_at[int];

    // Fill buffer state beside the data held in the interface
    bit                    fill_busy            [FILL_BUFS];
    int                    fill_free_at         [FILL_BUFS];

    // Events due, by cycle
    amu_cpl_t              exp_cpl[int];
    amu_line_evt_t         exp_evt[int];
    write_t                exp_wr[int];
    amu_fill_release_t     exp_rel[int];
    amu_payload_t          payload_at[int];
    victim_expect_t        exp_victim[int];

    victim_queue_t         victim_queue;
    bit                    victim_active;
    int                    victim_slot;
    bit                    victim_learn;

    e1_kind_e              e1_next;
    bit                    rst_target;
    int                    cycle;
    counters_t             count;
    counters_t             phase_start;
    string                 phase_name;
    bit                    finished;
    slot_list_t            used_slots;

    // Slots spread over the store, the last two included
    function new(virtual amu_exec_tb_if vif, int lines);
      this.vif      = vif;
      cycle         = 0;
      finished      = 1'b0;
      victim_active = 1'b0;
      e1_next       = E1_EMPTY;
      rst_target    = 1'b0;
      phase_name    = "reset";
      used_slots    = '{0, 1, lines / 4 + 1, lines / 2, 3 * lines / 4, lines - 2, lines - 1, 3};
    endfunction

    // FAILURE
    function void fail(string reason);
      $display("cycle %0d phase %s", cycle, phase_name);
      $display("TEST FAILED exec_unit: %s", reason);
      finished = 1'b1;
      $fatal(1);
    endfunction

    // RANDOM VALUES
    function line_data_t random_line();
      line_data_t line;
      for (int i = 0; i < LINE_W / 32; i++) line[i*32+:32] = $urandom();
      return line;
    endfunction

    function data_t random_data();
      return {$urandom(), $urandom()};
    endfunction

    function amu_issue_t random_issue();
      line_data_t bits = random_line();
      return amu_issue_t'(bits[$bits(amu_issue_t)-1:0]);
    endfunction

    function amu_payload_t random_payload();
      line_data_t bits = random_line();
      return amu_payload_t'(bits[$bits(amu_payload_t)-1:0]);
    endfunction

    function bit chance(int percent);
      return $urandom_range(99) < percent;
    endfunction

    // Corner values of a signed and an unsigned compare at the op's width. The
    // bits above a 4-byte operand are random because they must be ignored.
    function data_t corner_value(int index, bit wide);
      data_t value;
      int    width = wide ? 64 : 32;
      case (index)
        0: value = '0;
        1: value = 64'd1;
        2: value = '1;
        3: value = data_t'(1) << (width - 1);
        4: value = (data_t'(1) << (width - 1)) - 1;
        5: value = random_data();
        default: value = random_data() | (data_t'(1) << (width - 1));
      endcase
      if (!wide) value[63:32] = $urandom();
      return value;
    endfunction

    // LANE AND WORD HELPERS
    function lane_mask_t op_lanes(amu_size_e size, int position);
      case (size)
        SIZE_8B: return 4'b1111;
        SIZE_4B: return (position != 0) ? 4'b1100 : 4'b0011;
        default: return lane_mask_t'(1) << position;
      endcase
    endfunction

    function data_t width_mask(amu_size_e size);
      case (size)
        SIZE_8B: return '1;
        SIZE_4B: return 64'h0000_0000_ffff_ffff;
        default: return 64'h0000_0000_0000_ffff;
      endcase
    endfunction

    function int size_bits(amu_size_e size);
      return 8 << int'(size);
    endfunction

    function data_t read_field(line_data_t line, int word, amu_size_e size, int position);
      data_t value = line[word*DATA_W+:DATA_W];
      return (value >> (position * size_bits(size))) & width_mask(size);
    endfunction

    function line_data_t write_field(line_data_t line, int word, amu_size_e size, int position,
                                     data_t value);
      int low = word * DATA_W + position * size_bits(size);
      for (int i = 0; i < size_bits(size); i++) line[low+i] = value[i];
      return line;
    endfunction

    // INTEGER ALU REFERENCE
    function data_t alu_result(amu_opcode_e opcode, amu_size_e size, data_t old, data_t operand);
      data_t mask = width_mask(size);
      data_t a = old & mask;
      data_t b = operand & mask;
      bit    unsigned_less = a < b;
      bit    signed_less;
      if (size == SIZE_8B) signed_less = $signed(a) < $signed(b);
      else signed_less = $signed(a[31:0]) < $signed(b[31:0]);
      case (opcode)
        OP_SWAP, OP_CAS: return b;
        OP_ADD: return (a + b) & mask;
        OP_AND: return a & b;
        OP_OR: return a | b;
        OP_XOR: return a ^ b;
        OP_SMIN: return signed_less ? a : b;
        OP_SMAX: return signed_less ? b : a;
        OP_UMIN: return unsigned_less ? a : b;
        OP_UMAX: return unsigned_less ? b : a;
        default: fail($sformatf("testbench sent opcode %0h to the integer reference", opcode));
      endcase
      return '0;
    endfunction

    // SLOT AVAILABILITY
    function bit slot_quiet(int slot);
      return !last_issue.exists(slot) || last_issue[slot] <= cycle - (WRITE_DELAY + 1);
    endfunction

    // A slot takes no new op while its fill is in flight, and while a victim
    // read of it waits at the head of the queue or for its grant.
    function bit slot_open(int slot);
      if (fill_done_at.exists(slot) && fill_done_at[slot] >= cycle) return 1'b0;
      if (victim_active && victim_slot == slot) return 1'b0;
      if (victim_queue.size() > 0 && victim_queue[0].slot == slot) return 1'b0;
      return 1'b1;
    endfunction

    function int free_fill_buffer();
      for (int i = 0; i < FILL_BUFS; i++) if (!fill_busy[i]) return i;
      return -1;
    endfunction

    // FP ADD ISSUE RULE
    // No op may read a lane of an FP add issued in the FADD_HOLD cycles
    // before, because its sum is not yet in E5. Ops on other lanes, words and
    // slots issue freely.
    function bit fadd_free_at(int slot, int word, lane_mask_t lanes, int at);
      for (int lane = 0; lane < LANES_PER_WORD; lane++) begin
        int key = slot * LANES_PER_LINE + word * LANES_PER_WORD + lane;
        if (lanes[lane] && fadd_issued_at.exists(key) && at - fadd_issued_at[key] <= FADD_HOLD)
          return 1'b0;
      end
      return 1'b1;
    endfunction

    // Whether the op may issue in the next cycle
    function bit fadd_free(op_t op);
      if (op.status != ST_OK) return 1'b1;
      return fadd_free_at(op.slot, op.word, op_lanes(op.size, op.position), cycle + 1);
    endfunction

    function void check_fadd_rule(op_t op, lane_mask_t lanes);
      bit beside_lane = 1'b0;
      bit beside_word = 1'b0;
      bit after = 1'b0;
      if (!fadd_free_at(op.slot, op.word, lanes, cycle))
        fail($sformatf(
             "testbench broke the FP add issue rule: slot %0d word %0d lanes %b",
             op.slot,
             op.word,
             lanes
             ));
      for (int lane = 0; lane < LANES_PER_LINE; lane++) begin
        int key = op.slot * LANES_PER_LINE + lane;
        bit own = (lane / LANES_PER_WORD == op.word) && lanes[lane%LANES_PER_WORD];
        if (!fadd_issued_at.exists(key)) continue;
        if (own && cycle - fadd_issued_at[key] == FADD_HOLD + 1) after = 1'b1;
        if (!own && cycle - fadd_issued_at[key] == 1) begin
          if (lane / LANES_PER_WORD == op.word) beside_lane = 1'b1;
          else beside_word = 1'b1;
        end
      end
      if (after) count.after_fadd++;
      if (beside_lane) count.beside_fadd_lane++;
      if (beside_word) count.beside_fadd_word++;
      if (op.opcode == OP_FADD) begin
        for (int lane = 0; lane < LANES_PER_WORD; lane++) begin
          if (lanes[lane])
            fadd_issued_at[op.slot*LANES_PER_LINE+op.word*LANES_PER_WORD+lane] = cycle;
        end
      end
    endfunction

    // OP ACCEPTANCE
    // Applies the op to the model and books every port event it causes.
    function amu_issue_t accept_op(op_t op, output e1_kind_e kind);
      amu_issue_t   issue = random_issue();
      amu_payload_t payload;
      amu_cpl_t     cpl;
      line_data_t   line;
      data_t        old;
      data_t        result;
      bit           writes;
      amu_status_e  status;
      int           first_lane = op.word * LANES_PER_WORD;
      lane_mask_t   lanes = op_lanes(op.size, op.position);
      int           newest = -1000;
      int           oldest = -1000;
      bit           first = 1'b1;

      if (!slot_open(op.slot)) fail($sformatf("testbench issued to closed slot %0d", op.slot));

      payload.src      = src_t'($urandom());
      payload.txn      = txn_t'($urandom());
      payload.operand  = op.operand;
      payload.compare  = op.compare;

      issue.valid      = 1'b1;
      issue.entry      = entry_t'($urandom());
      issue.slot       = slot_t'(op.slot);
      issue.word       = word_idx_t'(op.word);
      issue.lanes      = lanes;
      issue.opcode     = op.opcode;
      issue.size       = op.size;
      issue.status     = op.status;
      issue.from_table = op.from_table;
      issue.fill       = op.fill;
      if (op.fill) issue.fill_idx = fill_idx_t'(op.fill_idx);
      if (op.from_table) payload_at[cycle+2] = payload;
      else issue.payload = payload;

      cpl.valid   = 1'b1;
      cpl.entry   = issue.entry;
      cpl.opcode  = op.opcode;
      cpl.rsp.src = payload.src;
      cpl.rsp.txn = payload.txn;
      count.ops++;

      // Error issue
      if (op.status != ST_OK) begin
        cpl.rsp.status = op.status;
        cpl.rsp.data = '0;
        exp_cpl[cycle+3] = cpl;
        kind = E1_ERROR;
        count.errors++;
        return issue;
      end

      // Fill head
      if (op.fill) begin
        if (fill_busy[op.fill_idx]) fail("testbench reused a busy fill buffer");
        if (!slot_quiet(op.slot)) fail("testbench filled a slot with ops in flight");
        fill_busy[op.fill_idx] = 1'b1;
        fill_free_at[op.fill_idx] = cycle + WRITE_DELAY + 1;
        model_line[op.slot] = vif.fill_mem[op.fill_idx];
        fill_done_at[op.slot] = cycle + WRITE_DELAY;
        exp_rel[cycle+WRITE_DELAY] = '{valid: 1'b1, idx: fill_idx_t'(op.fill_idx)};
        count.fills++;
      end
      if (!model_line.exists(op.slot)) fail($sformatf("testbench used unknown slot %0d", op.slot));
      check_fadd_rule(op, lanes);

      // Where the op's lanes were last written, for coverage
      for (int lane = 0; lane < LANES_PER_WORD; lane++) begin
        int key = op.slot * LANES_PER_LINE + first_lane + lane;
        int written = lane_written_at.exists(key) ? lane_written_at[key] : -1000;
        if (!lanes[lane]) continue;
        if (first || written > newest) newest = written;
        if (first || written < oldest) oldest = written;
        first = 1'b0;
      end
      if (!op.fill && newest != oldest && cycle - newest <= WRITE_DELAY - 1) count.mixed_sources++;
      if (!op.fill && cycle - newest >= 1 && cycle - newest <= 6) count.spacing[cycle-newest]++;

      // Sequential result
      line = model_line[op.slot];
      old  = read_field(line, op.word, op.size, op.position);
      if (op.opcode == OP_FADD) begin
        result = data_t'(amu_ref_fadd(op.size == SIZE_2B, old[31:0], op.operand[31:0]));
        count.fadd++;
        if (op.size == SIZE_2B) count.fadd_bf16++;
        if (op.fill) count.fadd_fill++;
      end else begin
        result = alu_result(op.opcode, op.size, old, op.operand);
      end
      writes = 1'b1;
      status = ST_OK;
      if (op.opcode == OP_CAS && (op.compare & width_mask(op.size)) != old) begin
        writes = 1'b0;
        status = ST_CMP_FAIL;
        count.cmp_fail++;
        if (op.fill) count.fills_no_write++;
      end
      if (writes) begin
        line = write_field(line, op.word, op.size, op.position, result);
        for (int lane = 0; lane < LANES_PER_WORD; lane++) begin
          if (lanes[lane]) lane_written_at[op.slot*LANES_PER_LINE+first_lane+lane] = cycle;
        end
      end
      model_line[op.slot] = line;
      last_issue[op.slot] = cycle;

      // Completion, line event and write
      cpl.rsp.status = status;
      cpl.rsp.data = old;
      exp_cpl[cycle+3] = cpl;
      exp_evt[cycle+WRITE_DELAY] = '{
          valid: 1'b1,
          slot: slot_t'(op.slot),
          fill: op.fill,
          modified: writes
      };
      if (op.fill) begin
        exp_wr[cycle+WRITE_DELAY] = '{slot: slot_t'(op.slot), lanes: '1, data: line};
      end else if (writes) begin
        exp_wr[cycle+WRITE_DELAY] = '{
            slot: slot_t'(op.slot),
            lanes: line_lane_mask_t'(lanes) << first_lane,
            data: line
        };
      end else begin
        count.no_write++;
      end

      kind = op.fill ? E1_FILL : E1_READ;
      return issue;
    endfunction

    // CYCLE CHECKS
    function string cpl_text(amu_cpl_t cpl);
      return $sformatf(
          "valid %0d entry %0d opcode %0h src %0h txn %0h status %0h data %016h",
          cpl.valid,
          cpl.entry,
          cpl.opcode,
          cpl.rsp.src,
          cpl.rsp.txn,
          cpl.rsp.status,
          cpl.rsp.data
      );
    endfunction

    function string evt_text(amu_line_evt_t evt);
      return $sformatf("valid %0d slot %0d fill %0d modified %0d", evt.valid, evt.slot, evt.fill,
                       evt.modified);
    endfunction

    function string release_text(amu_fill_release_t release_evt);
      return $sformatf("valid %0d idx %0d", release_evt.valid, release_evt.idx);
    endfunction

    function void check_completion();
      if (exp_cpl.exists(cycle)) begin
        if (vif.cpl !== exp_cpl[cycle])
          fail({
               "completion mismatch: expected ",
               cpl_text(exp_cpl[cycle]),
               ", seen ",
               cpl_text(vif.cpl)
               });
        exp_cpl.delete(cycle);
        count.cpl++;
      end else if (vif.cpl.valid !== 1'b0) begin
        fail($sformatf("completion with no op in E3: %s", cpl_text(vif.cpl)));
      end
    endfunction

    function void check_line_event();
      if (exp_evt.exists(cycle)) begin
        if (vif.line_evt !== exp_evt[cycle])
          fail({
               "line event mismatch: expected ",
               evt_text(exp_evt[cycle]),
               ", seen ",
               evt_text(vif.line_evt)
               });
        exp_evt.delete(cycle);
        count.evt++;
      end else if (vif.line_evt.valid !== 1'b0) begin
        fail($sformatf("line event with no op in E5: %s", evt_text(vif.line_evt)));
      end
    endfunction

    // A write enable with no lane enabled counts as no write.
    function void check_write();
      line_lane_mask_t written = vif.ls_wr_en ? vif.ls_wr_lane_en : '0;
      write_t expected;
      if (!exp_wr.exists(cycle)) begin
        if (written !== '0)
          fail($sformatf(
               "line store write with nothing to write: slot %0d lanes %016h",
               vif.ls_wr_slot,
               written
               ));
        return;
      end
      expected = exp_wr[cycle];
      if (written !== expected.lanes || vif.ls_wr_slot !== expected.slot)
        fail($sformatf(
             "write mismatch: expected slot %0d lanes %016h, seen slot %0d lanes %016h",
             expected.slot,
             expected.lanes,
             vif.ls_wr_slot,
             written
             ));
      for (int lane = 0; lane < LANES_PER_LINE; lane++) begin
        if (expected.lanes[lane] &&
            vif.ls_wr_data[lane*LANE_W+:LANE_W] !== expected.data[lane*LANE_W+:LANE_W])
          fail($sformatf(
               "write data mismatch in slot %0d lane %0d: expected %04h, seen %04h",
               expected.slot,
               lane,
               expected.data[lane*LANE_W+:LANE_W],
               vif.ls_wr_data[lane*LANE_W+:LANE_W]
               ));
      end
      exp_wr.delete(cycle);
      count.writes++;
    endfunction

    function void check_release();
      if (exp_rel.exists(cycle)) begin
        if (vif.fill_release !== exp_rel[cycle])
          fail({
               "fill release mismatch: expected ",
               release_text(exp_rel[cycle]),
               ", seen ",
               release_text(vif.fill_release)
               });
        exp_rel.delete(cycle);
        count.releases++;
      end else if (vif.fill_release.valid !== 1'b0) begin
        fail($sformatf("fill release with no fill in E5: %s", release_text(vif.fill_release)));
      end
    endfunction

    function void check_victim(e1_kind_e e1_kind);
      // Data one cycle after the grant
      if (exp_victim.exists(cycle)) begin
        victim_expect_t expected = exp_victim[cycle];
        if (vif.victim_data.valid !== 1'b1) fail("victim data missing one cycle after the grant");
        if (expected.learn) begin
          model_line[expected.slot] = vif.victim_data.data;
        end else if (vif.victim_data.data !== expected.data) begin
          for (int lane = 0; lane < LANES_PER_LINE; lane++) begin
            if (vif.victim_data.data[lane*LANE_W+:LANE_W] !== expected.data[lane*LANE_W+:LANE_W])
              $display(
                  "slot %0d lane %0d: expected %04h, seen %04h",
                  expected.slot,
                  lane,
                  expected.data[lane*LANE_W+:LANE_W],
                  vif.victim_data.data[lane*LANE_W+:LANE_W]
              );
          end
          fail($sformatf("victim data of slot %0d differs from the reference", expected.slot));
        end
        exp_victim.delete(cycle);
        count.victims++;
      end else if (vif.victim_data.valid !== 1'b0) begin
        fail("victim data with no grant in the previous cycle");
      end

      // Grant only while E1 needs no read
      if (!victim_active) return;
      case (e1_kind)
        E1_READ:  if (vif.victim_gnt) fail("victim read granted while E1 needs the read port");
        E1_EMPTY: if (!vif.victim_gnt) fail("victim read refused while E1 is empty");
        default:  if (!vif.victim_gnt) count.refusals++;
      endcase
      if (vif.victim_gnt) begin
        if (e1_kind == E1_EMPTY) count.grants_free++;
        else count.grants_busy++;
        exp_victim[cycle+1] = victim_expect_t'{
            slot: victim_slot,
            learn: victim_learn,
            data: model_line.exists(victim_slot) ? model_line[victim_slot] : '0
        };
        victim_active = 1'b0;
      end
    endfunction

    // RESET UNDER TRAFFIC
    // Every event still due is dropped. A slot with a write not yet made may or
    // may not hold it, so it leaves the model and is read back after the reset.
    function void drop_in_flight();
      int relearn[$];
      exp_cpl.delete();
      exp_evt.delete();
      exp_wr.delete();
      exp_rel.delete();
      exp_victim.delete();
      payload_at.delete();
      e1_next = E1_EMPTY;
      if (victim_active)
        victim_queue.push_front(victim_job_t'{slot: victim_slot, learn: victim_learn});
      victim_active = 1'b0;
      for (int i = 0; i < FILL_BUFS; i++) begin
        fill_busy[i] = 1'b0;
        vif.fill_mem[i] = random_line();
      end
      foreach (model_line[slot]) if (!slot_quiet(slot)) relearn.push_back(slot);
      foreach (relearn[i]) begin
        model_line.delete(relearn[i]);
        victim_queue.push_back(victim_job_t'{slot: relearn[i], learn: 1'b1});
      end
      last_issue.delete();
      fill_done_at.delete();
      fadd_issued_at.delete();
    endfunction

    // ONE CYCLE
    // Inputs change at the falling edge and outputs are checked just after,
    // so each check sees the cycle that the next rising edge will end.
    task run_cycle(bit has_op, op_t op);
      amu_issue_t issue;
      e1_kind_e   kind = E1_EMPTY;
      e1_kind_e   e1_kind;

      @(negedge vif.clk_i);
      cycle++;
      e1_kind = e1_next;

      // Reset edges
      if (vif.rst_ni && !rst_target) begin
        drop_in_flight();
        e1_kind = E1_EMPTY;
      end
      vif.rst_ni = rst_target;

      // Fill buffers released in E5 last cycle
      for (int i = 0; i < FILL_BUFS; i++) begin
        if (fill_busy[i] && fill_free_at[i] == cycle) begin
          fill_busy[i] = 1'b0;
          vif.fill_mem[i] = random_line();
        end
      end

      // Issue
      if (has_op && vif.rst_ni) begin
        issue = accept_op(op, kind);
      end else begin
        issue = random_issue();
        issue.valid = 1'b0;
      end
      vif.issue = issue;
      e1_next   = kind;

      // Payload of a table-issued op in E2
      if (payload_at.exists(cycle)) begin
        vif.payload = payload_at[cycle];
        payload_at.delete(cycle);
      end else begin
        vif.payload = random_payload();
      end

      // Victim requester
      if (!victim_active && victim_queue.size() > 0 && vif.rst_ni) begin
        int slot = victim_queue[0].slot;
        if (slot_quiet(slot) && !(has_op && op.slot == slot)) begin
          victim_active = 1'b1;
          victim_slot   = slot;
          victim_learn  = victim_queue[0].learn;
          void'(victim_queue.pop_front());
        end
      end
      vif.victim_req.valid = victim_active;
      vif.victim_req.slot  = victim_active ? slot_t'(victim_slot) : slot_t'($urandom());

      #SETTLE;
      check_completion();
      check_line_event();
      check_write();
      check_release();
      check_victim(e1_kind);
    endtask

    task idle(int cycles);
      op_t none;
      repeat (cycles) run_cycle(1'b0, none);
    endtask

    task issue_op(op_t op);
      run_cycle(1'b1, op);
    endtask

    // Waits out the hold of an FP add on the op's lanes, as issue does
    task issue_held(op_t op);
      while (!fadd_free(op)) idle(1);
      issue_op(op);
    endtask

    // OP BUILDERS
    function op_t int_op(int slot, int word, amu_size_e size, int position, amu_opcode_e opcode,
                         data_t operand, data_t compare = '0);
      op_t op;
      op.fill       = 1'b0;
      op.fill_idx   = 0;
      op.from_table = chance(50);
      op.slot       = slot;
      op.word       = word;
      op.position   = (size == SIZE_8B) ? 0 : position;
      op.size       = size;
      op.opcode     = opcode;
      op.status     = ST_OK;
      op.operand    = operand;
      op.compare    = compare;
      return op;
    endfunction

    function amu_opcode_e random_int_opcode();
      return amu_opcode_e'($urandom_range(int'(OP_UMAX), int'(OP_SWAP)));
    endfunction

    // A random integer op whose compare matches the current value half the time.
    function op_t random_op(int slot, int word, amu_size_e size, int position);
      data_t operand = corner_value($urandom_range(6), size == SIZE_8B);
      data_t compare = random_data();
      if (chance(50) && model_line.exists(slot)) begin
        compare = read_field(model_line[slot], word, size, position);
        if (size != SIZE_8B) compare[63:32] = $urandom();
      end
      return int_op(slot, word, size, position, random_int_opcode(), operand, compare);
    endfunction

    function op_t random_shape_op(int slot, int word);
      amu_size_e size = chance(50) ? SIZE_8B : SIZE_4B;
      return random_op(slot, word, size, $urandom_range(1));
    endfunction

    function op_t error_op(int slot, int word);
      amu_status_e statuses[6] = '{
          ST_ERR_OPCODE,
          ST_ERR_SIZE,
          ST_ERR_ALIGN,
          ST_ERR_UNSUPPORTED,
          ST_ERR_BARRIER,
          ST_ERR_FETCH
      };
      op_t op = random_shape_op(slot, word);
      op.status = statuses[$urandom_range(5)];
      op.opcode = amu_opcode_e'($urandom_range(15));
      return op;
    endfunction

    // Loads a fresh line into a free fill buffer and returns its index.
    function int load_fill(line_data_t line);
      int index = free_fill_buffer();
      if (index < 0) fail("testbench found no free fill buffer");
      vif.fill_mem[index] = line;
      return index;
    endfunction

    function op_t fill_op(op_t head, int fill_idx);
      head.fill = 1'b1;
      head.fill_idx = fill_idx;
      return head;
    endfunction

    // FP ADD OPERANDS
    // Zeros, ones, subnormals, the normal limits, infinities, quiet and
    // signaling NaNs, a rounding tie and a value just below 2
    function logic [31:0] fp_corner(bit bf16, int index);
      logic [31:0] float32[16] = '{
          32'h0000_0000,
          32'h8000_0000,
          32'h3F80_0000,
          32'hBF80_0000,
          32'h0000_0001,
          32'h807F_FFFF,
          32'h0080_0000,
          32'h8080_0000,
          32'h7F7F_FFFF,
          32'hFF7F_FFFF,
          32'h7F80_0000,
          32'hFF80_0000,
          32'h7FC0_0000,
          32'h7F80_0001,
          32'h3FFF_FFFF,
          32'h4B00_0001
      };
      logic [15:0] bfloat16[16] = '{
          16'h0000,
          16'h8000,
          16'h3F80,
          16'hBF80,
          16'h0001,
          16'h807F,
          16'h0080,
          16'h8080,
          16'h7F7F,
          16'hFF7F,
          16'h7F80,
          16'hFF80,
          16'h7FC0,
          16'h7F81,
          16'h3FFF,
          16'h4301
      };
      return bf16 ? {16'h0000, bfloat16[index]} : float32[index];
    endfunction

    // A value whose exponent is within one of the given value's, so the sum
    // cancels, carries or rounds at the interesting places.
    function logic [31:0] fp_close(bit bf16, logic [31:0] centre);
      int          fraction_w = bf16 ? 7 : 23;
      int          width = bf16 ? 16 : 32;
      int          exponent = int'((centre >> fraction_w) & 32'hFF) + int'($urandom_range(2)) - 1;
      logic [31:0] fraction = $urandom() & ((32'd1 << fraction_w) - 1);
      logic [31:0] sign = ($urandom_range(1) == 1) ? 32'd1 << (width - 1) : 32'd0;
      if (exponent < 0) exponent = 0;
      if (exponent > 254) exponent = 254;
      if (chance(20)) fraction = centre & ((32'd1 << fraction_w) - 1);
      if (chance(10)) fraction = fraction ^ 32'd1;
      return sign | (32'(exponent) << fraction_w) | fraction;
    endfunction

    function logic [31:0] fp_value(bit bf16, logic [31:0] centre);
      int pick = $urandom_range(99);
      if (pick < 30) return fp_corner(bf16, $urandom_range(15));
      if (pick < 40) return centre ^ (bf16 ? 32'h0000_8000 : 32'h8000_0000);
      if (pick < 80) return fp_close(bf16, centre);
      return bf16 ? {16'h0000, 16'($urandom())} : $urandom();
    endfunction

    // FP ADD BUILDERS
    // The operand bits above the format are random because they must be
    // ignored.
    function op_t fadd_op(int slot, int word, bit bf16, int position, logic [31:0] value);
      op_t op = int_op(slot, word, bf16 ? SIZE_2B : SIZE_4B, position, OP_FADD, random_data());
      if (bf16) op.operand[15:0] = value[15:0];
      else op.operand[31:0] = value;
      return op;
    endfunction

    function op_t random_fadd_at(int slot, int word, bit bf16, int position);
      amu_size_e size = bf16 ? SIZE_2B : SIZE_4B;
      logic [31:0] current = '0;
      if (model_line.exists(slot))
        current = 32'(read_field(model_line[slot], word, size, position));
      return fadd_op(slot, word, bf16, position, fp_value(bf16, current));
    endfunction

    function op_t random_fadd(int slot, int word);
      bit bf16 = chance(50);
      return random_fadd_at(slot, word, bf16, bf16 ? $urandom_range(3) : $urandom_range(1));
    endfunction

    function op_t random_mix_op(int slot, int word, int fadd_percent);
      return chance(fadd_percent) ? random_fadd(slot, word) : random_shape_op(slot, word);
    endfunction

    // PHASE BOOKKEEPING
    function void phase_begin(string name);
      phase_name  = name;
      phase_start = count;
    endfunction

    function void require(bit condition, string what);
      if (!condition) fail($sformatf("phase %s did not exercise %s", phase_name, what));
    endfunction

    // Counts of the current phase alone
    function counters_t phase_counts();
      counters_t delta;
      delta.ops            = count.ops - phase_start.ops;
      delta.cpl            = count.cpl - phase_start.cpl;
      delta.evt            = count.evt - phase_start.evt;
      delta.writes         = count.writes - phase_start.writes;
      delta.no_write       = count.no_write - phase_start.no_write;
      delta.releases       = count.releases - phase_start.releases;
      delta.victims        = count.victims - phase_start.victims;
      delta.grants_free    = count.grants_free - phase_start.grants_free;
      delta.grants_busy    = count.grants_busy - phase_start.grants_busy;
      delta.refusals       = count.refusals - phase_start.refusals;
      delta.cmp_fail       = count.cmp_fail - phase_start.cmp_fail;
      delta.errors         = count.errors - phase_start.errors;
      delta.fills          = count.fills - phase_start.fills;
      delta.fills_no_write = count.fills_no_write - phase_start.fills_no_write;
      delta.mixed_sources  = count.mixed_sources - phase_start.mixed_sources;
      for (int i = 0; i < 7; i++) delta.spacing[i] = count.spacing[i] - phase_start.spacing[i];
      delta.fadd             = count.fadd - phase_start.fadd;
      delta.fadd_bf16        = count.fadd_bf16 - phase_start.fadd_bf16;
      delta.fadd_fill        = count.fadd_fill - phase_start.fadd_fill;
      delta.after_fadd       = count.after_fadd - phase_start.after_fadd;
      delta.beside_fadd_lane = count.beside_fadd_lane - phase_start.beside_fadd_lane;
      delta.beside_fadd_word = count.beside_fadd_word - phase_start.beside_fadd_word;
      return delta;
    endfunction

    function void require_every_spacing();
      counters_t delta = phase_counts();
      for (int spacing = 1; spacing <= 6; spacing++)
      require(delta.spacing[spacing] > 0, $sformatf("dependent ops at spacing %0d", spacing));
    endfunction

    function void phase_end();
      counters_t delta = phase_counts();
      string     spacing = "";
      for (int i = 1; i <= 6; i++) spacing = {spacing, $sformatf(" %0d", delta.spacing[i])};
      $display("phase %-8s ops %5d cpl %5d evt %5d writes %5d no-write %4d fills %3d victims %3d",
               phase_name, delta.ops, delta.cpl, delta.evt, delta.writes, delta.no_write,
               delta.fills, delta.victims);
      $display("         cmp-fail %4d errors %3d mixed-lanes %4d grants %0d/%0d refused %0d",
               delta.cmp_fail, delta.errors, delta.mixed_sources, delta.grants_free,
               delta.grants_busy, delta.refusals);
      $display("         dependent ops at spacing 1 to 6:%s", spacing);
      if (delta.fadd > 0)
        $display(
            "         fp-add %4d bf16 %4d fill %2d after-hold %4d beside-lane %4d beside-word %4d",
            delta.fadd,
            delta.fadd_bf16,
            delta.fadd_fill,
            delta.after_fadd,
            delta.beside_fadd_lane,
            delta.beside_fadd_word
        );
      require(delta.cpl > 0, "a checked completion");
      require(delta.victims > 0, "a victim read-back");
    endfunction

    task wait_victims();
      while (victim_queue.size() > 0 || victim_active || exp_victim.size() > 0) idle(1);
    endtask

    // Waits out the pipeline, then reads every known slot back through the
    // victim port and compares it with the model.
    task drain_and_compare();
      int victims_start;
      int slots = 0;
      wait_victims();
      idle(WRITE_DELAY + 3);
      victims_start = count.victims;
      foreach (model_line[slot]) begin
        victim_queue.push_back(victim_job_t'{slot: slot, learn: 1'b0});
        slots++;
      end
      wait_victims();
      idle(2);
      if (count.victims - victims_start != slots) fail("victim read-back count mismatch");
      if (exp_cpl.size() != 0 || exp_evt.size() != 0 || exp_wr.size() != 0 || exp_rel.size() != 0)
        fail("events still due after the drain");
    endtask

    // PHASE: RESET AND FIRST FILLS
    // The first op after reset is a fill. Every third slot starts from its
    // random power-up contents, learned through a victim read.
    task phase_init();
      op_t op;
      int  index;
      phase_begin("init");

      index = load_fill(random_line());
      op = fill_op(int_op(used_slots[0], 3, SIZE_8B, 0, OP_ADD, random_data()), index);
      rst_target = 1'b1;
      issue_op(op);

      for (int i = 1; i < used_slots.size(); i++) begin
        if (i % 3 == 2) begin
          victim_queue.push_back(victim_job_t'{slot: used_slots[i], learn: 1'b1});
        end else begin
          while (free_fill_buffer() < 0) idle(1);
          index = load_fill(random_line());
          issue_op(fill_op(random_shape_op(used_slots[i], $urandom_range(WORDS_PER_LINE - 1)), index
                   ));
        end
      end
      wait_victims();
      drain_and_compare();
      require(phase_counts().fills >= 2, "fills");
      phase_end();
    endtask

    // PHASE: EVERY OPCODE AT BOTH SIZES
    // Each word is set with a swap and then takes the op under test. Pairs sit
    // eight cycles apart, so this phase checks the ALU without forwarding.
    task phase_alu();
      int slot = used_slots[0];
      op_t set_ops[WORDS_PER_LINE];
      op_t test_ops[WORDS_PER_LINE];
      int pending = 0;
      phase_begin("alu");
      for (int opcode = int'(OP_SWAP); opcode <= int'(OP_UMAX); opcode++) begin
        for (int shape = 0; shape < 3; shape++) begin
          amu_size_e size = (shape == 2) ? SIZE_8B : SIZE_4B;
          int position = (shape == 1) ? 1 : 0;
          for (int first = 0; first < 7; first++) begin
            for (int second = 0; second < 7; second++) begin
              data_t old = corner_value(first, size == SIZE_8B);
              data_t operand = corner_value(second, size == SIZE_8B);
              data_t compare = chance(50) ? old : operand;
              if (size != SIZE_8B) compare[63:32] = $urandom();
              set_ops[pending] = int_op(slot, pending, size, position, OP_SWAP, old);
              test_ops[pending] =
                  int_op(slot, pending, size, position, amu_opcode_e'(opcode), operand, compare);
              pending++;
              if (pending == WORDS_PER_LINE) begin
                for (int w = 0; w < WORDS_PER_LINE; w++) issue_op(set_ops[w]);
                for (int w = 0; w < WORDS_PER_LINE; w++) issue_op(test_ops[w]);
                pending = 0;
              end
            end
          end
        end
      end
      for (int w = 0; w < pending; w++) issue_op(set_ops[w]);
      for (int w = 0; w < pending; w++) issue_op(test_ops[w]);
      drain_and_compare();
      require(phase_counts().cmp_fail > 0, "a failed compare-and-swap");
      phase_end();
    endtask

    // PHASE: COMPARE-AND-SWAP
    task phase_cas();
      int slot = used_slots[1];
      phase_begin("cas");
      for (int shape = 0; shape < 3; shape++) begin
        amu_size_e size = (shape == 2) ? SIZE_8B : SIZE_4B;
        int position = (shape == 1) ? 1 : 0;
        int top = (size == SIZE_8B) ? 63 : 31;
        for (int gap = 0; gap <= 6; gap++) begin
          int    word = $urandom_range(WORDS_PER_LINE - 1);
          data_t current = read_field(model_line[slot], word, size, position);
          data_t upper = (size == SIZE_8B) ? '0 : {$urandom(), 32'b0};

          // Success, failure, a read behind the failure, a second failure
          issue_op(int_op(slot, word, size, position, OP_CAS, random_data(), current | upper));
          idle(gap);
          current = read_field(model_line[slot], word, size, position);
          issue_op(int_op(
                   slot,
                   word,
                   size,
                   position,
                   OP_CAS,
                   random_data(),
                   current ^ (data_t'(1) << $urandom_range(
                       top))
                   ));
          idle(gap);
          issue_op(int_op(slot, word, size, position, OP_OR, '0));
          issue_op(int_op(
                   slot, word, size, position, OP_CAS, random_data(), current ^ (data_t'(1) << top)
                   ));
          issue_op(int_op(slot, word, size, position, OP_ADD, 64'd1));
        end
      end
      drain_and_compare();
      require(phase_counts().cmp_fail >= 42, "failed compare-and-swaps");
      require(phase_counts().no_write >= 42, "compare-and-swaps writing nothing");
      phase_end();
    endtask

    // PHASE: DEPENDENT OPS AT EVERY SPACING
    task phase_spacing();
      int slot = used_slots[0];
      int other = used_slots[1];
      phase_begin("spacing");
      for (int spacing = 1; spacing <= 6; spacing++) begin
        for (int shapes = 0; shapes < 9; shapes++) begin
          amu_size_e first_size = (shapes / 3 == 2) ? SIZE_8B : SIZE_4B;
          amu_size_e second_size = (shapes % 3 == 2) ? SIZE_8B : SIZE_4B;
          int first_half = (shapes / 3 == 1) ? 1 : 0;
          int second_half = (shapes % 3 == 1) ? 1 : 0;
          for (int round = 0; round < 4; round++) begin
            int word = $urandom_range(WORDS_PER_LINE - 1);

            // Writer then dependent reader
            issue_op(
                int_op(
                slot, word, first_size, first_half, chance(50) ? OP_ADD : OP_SWAP, random_data()));
            idle(spacing - 1);
            issue_op(random_op(slot, word, second_size, second_half));
            idle(6);

            // Chain of eight ops at this spacing
            for (int link = 0; link < 8; link++) begin
              if (link % 2 == 0) issue_op(random_op(slot, word, first_size, first_half));
              else issue_op(random_op(slot, word, second_size, second_half));
              idle(spacing - 1);
            end
            idle(6);

            // Same word of another slot in between
            issue_op(int_op(slot, word, first_size, first_half, OP_SWAP, random_data()));
            idle(spacing - 1);
            issue_op(random_op(other, word, second_size, second_half));
            idle(spacing - 1);
            issue_op(random_op(slot, word, second_size, second_half));
            idle(6);
          end
        end
      end
      drain_and_compare();
      require_every_spacing();
      phase_end();
    endtask

    // PHASE: MIXED SIZES ON LANES OF ONE WORD AND ADJACENT WORDS
    task phase_lanes();
      int slot = used_slots[2];
      phase_begin("lanes");
      for (int spacing = 1; spacing <= 4; spacing++) begin
        for (int pattern = 0; pattern < 4; pattern++) begin
          int word = $urandom_range(WORDS_PER_LINE - 2);
          case (pattern)
            0: begin
              issue_op(random_op(slot, word, SIZE_8B, 0));
              idle(spacing - 1);
              issue_op(random_op(slot, word, SIZE_4B, 0));
              idle(spacing - 1);
              issue_op(random_op(slot, word, SIZE_4B, 1));
              idle(spacing - 1);
              issue_op(random_op(slot, word, SIZE_8B, 0));
            end
            1: begin
              issue_op(random_op(slot, word, SIZE_4B, 1));
              idle(spacing - 1);
              issue_op(random_op(slot, word, SIZE_4B, 0));
              idle(spacing - 1);
              issue_op(random_op(slot, word, SIZE_8B, 0));
              idle(spacing - 1);
              issue_op(random_op(slot, word, SIZE_4B, 1));
              idle(spacing - 1);
              issue_op(random_op(slot, word, SIZE_8B, 0));
            end
            2: begin
              issue_op(random_op(slot, word, SIZE_8B, 0));
              idle(spacing - 1);
              issue_op(random_op(slot, word + 1, SIZE_8B, 0));
              idle(spacing - 1);
              issue_op(random_op(slot, word, SIZE_4B, 1));
              idle(spacing - 1);
              issue_op(random_op(slot, word + 1, SIZE_4B, 0));
              idle(spacing - 1);
              issue_op(random_op(slot, word, SIZE_8B, 0));
              idle(spacing - 1);
              issue_op(random_op(slot, word + 1, SIZE_8B, 0));
            end
            default: begin
              issue_op(random_op(slot, word, SIZE_4B, 0));
              issue_op(random_op(slot, word + 1, SIZE_4B, 1));
              issue_op(random_op(slot, word, SIZE_4B, 1));
              issue_op(random_op(slot, word + 1, SIZE_4B, 0));
              idle(spacing - 1);
              issue_op(random_op(slot, word, SIZE_8B, 0));
              issue_op(random_op(slot, word + 1, SIZE_8B, 0));
            end
          endcase
          idle(6);
        end
      end

      // Random sizes on two adjacent words
      for (int i = 0; i < 600; i++) begin
        issue_op(random_shape_op(slot, 4 + $urandom_range(1)));
        if (chance(30)) idle($urandom_range(5, 1));
      end
      drain_and_compare();
      require(phase_counts().mixed_sources > 0, "an op taking its lanes from different stages");
      phase_end();
    endtask

    // PHASE: FILLS
    // The next op of a filled slot issues in the cycle after the fill's E5.
    task phase_fill();
      int first_slot = used_slots[3];
      int second_slot = used_slots[4];
      int busy_slot = used_slots[0];
      int index;
      int word;
      line_data_t line;
      op_t head;
      phase_begin("fill");

      // Failed compare-and-swap as head
      for (int shape = 0; shape < 3; shape++) begin
        amu_size_e size = (shape == 2) ? SIZE_8B : SIZE_4B;
        int position = (shape == 1) ? 1 : 0;
        word = $urandom_range(WORDS_PER_LINE - 1);
        line = random_line();
        while (!slot_quiet(first_slot)) idle(1);
        index = load_fill(line);
        head = int_op(
            first_slot,
            word,
            size,
            position,
            OP_CAS,
            random_data(),
            read_field(
                line, word, size, position) ^ 64'h1
        );
        issue_op(fill_op(head, index));
        idle(WRITE_DELAY);
        issue_op(random_op(first_slot, word, size, position));
        for (int w = 0; w < WORDS_PER_LINE; w++) issue_op(random_shape_op(first_slot, w));
        idle(6);
      end

      // Add and successful compare-and-swap as head
      for (int shape = 0; shape < 6; shape++) begin
        amu_size_e size = (shape % 3 == 2) ? SIZE_8B : SIZE_4B;
        int position = (shape % 3 == 1) ? 1 : 0;
        word = $urandom_range(WORDS_PER_LINE - 1);
        line = random_line();
        while (!slot_quiet(second_slot)) idle(1);
        index = load_fill(line);
        if (shape < 3) begin
          head = int_op(second_slot, word, size, position, OP_ADD, random_data());
        end else begin
          head = int_op(
              second_slot,
              word,
              size,
              position,
              OP_CAS,
              random_data(),
              read_field(
                  line, word, size, position)
          );
        end
        issue_op(fill_op(head, index));
        idle(WRITE_DELAY);
        issue_op(random_op(second_slot, word, size, position));
        issue_op(random_op(second_slot, word, SIZE_8B, 0));
        idle(6);
      end

      // Fill beside traffic to the same word of another slot
      for (int offset = 0; offset < 4; offset++) begin
        word = $urandom_range(WORDS_PER_LINE - 1);
        while (!slot_quiet(first_slot)) idle(1);
        for (int i = 0; i < offset; i++) issue_op(random_op(busy_slot, word, SIZE_8B, 0));
        index = load_fill(random_line());
        issue_op(fill_op(random_shape_op(first_slot, word), index));
        for (int i = 0; i < WRITE_DELAY; i++) issue_op(random_shape_op(busy_slot, word));
        issue_op(random_shape_op(first_slot, word));
        issue_op(random_shape_op(busy_slot, word));
        issue_op(random_shape_op(first_slot, word));
        idle(6);
      end

      // Four fills back to back
      for (int round = 0; round < 3; round++) begin
        idle(6);
        for (int i = 0; i < FILL_BURST; i++) begin
          index = load_fill(random_line());
          issue_op(fill_op(
                   random_shape_op(used_slots[3+i], $urandom_range(WORDS_PER_LINE - 1)), index));
        end
        idle(WRITE_DELAY - FILL_BURST + 1);
        for (int i = 0; i < FILL_BURST; i++) begin
          for (int w = 0; w < WORDS_PER_LINE; w++) issue_op(random_shape_op(used_slots[3+i], w));
        end
      end
      drain_and_compare();
      require(phase_counts().releases == phase_counts().fills, "one release per fill");
      require(phase_counts().fills >= 20, "fills");
      require(phase_counts().fills_no_write >= 3, "fills whose head writes nothing");
      phase_end();
    endtask

    // PHASE: ERROR ISSUES
    // Errors sit between ops on the same word, so one that wrote or forwarded
    // would change what the next op returns.
    task phase_error();
      int slot = used_slots[1];
      phase_begin("error");
      for (int spacing = 0; spacing <= 3; spacing++) begin
        for (int i = 0; i < 12; i++) begin
          int  word = $urandom_range(WORDS_PER_LINE - 1);
          op_t bad = error_op(slot, word);
          issue_op(random_op(slot, word, SIZE_8B, 0));
          idle(spacing);
          issue_op(bad);
          idle(spacing);
          issue_op(random_shape_op(slot, word));
          bad = error_op(slot, word);
          bad.opcode = OP_SWAP;
          bad.size = SIZE_8B;
          bad.position = 0;
          bad.from_table = 1'b1;
          issue_op(bad);
          issue_op(random_op(slot, word, SIZE_8B, 0));
        end
        idle(6);
      end
      drain_and_compare();
      require(phase_counts().errors >= 96, "error issues");
      phase_end();
    endtask

    // PHASE: VICTIM READS BESIDE OPS
    task phase_victim();
      int hot [2];
      int cold[$];
      phase_begin("victim");
      hot[0] = used_slots[0];
      hot[1] = used_slots[1];
      for (int i = 2; i < used_slots.size(); i++) cold.push_back(used_slots[i]);
      for (int i = 0; i < 1500; i++) begin
        int pick = $urandom_range(1);
        int slot = hot[pick];
        int word = $urandom_range(3);

        // Victim requests
        if (victim_queue.size() == 0 && chance(20)) begin
          if (chance(70))
            victim_queue.push_back(victim_job_t
'{slot: cold[$urandom_range(cold.size()-1)], learn: 1'b0});
          else victim_queue.push_back(victim_job_t'{slot: hot[$urandom_range(1)], learn: 1'b0});
        end

        // Ops in bursts with gaps
        if (!slot_open(slot)) slot = hot[1-pick];
        if (!slot_open(slot) || chance(25)) begin
          idle(1);
        end else if (chance(4) && free_fill_buffer() >= 0 && slot_quiet(slot)) begin
          int index = load_fill(random_line());
          issue_op(fill_op(random_shape_op(slot, word), index));
        end else if (chance(6)) begin
          issue_op(error_op(slot, word));
        end else begin
          issue_op(random_shape_op(slot, word));
        end
      end
      drain_and_compare();
      require(phase_counts().grants_free >= 20, "victim grants");
      phase_end();
    endtask

    // PHASE: LONG RANDOM STREAM
    task phase_random();
      int stream_slots[4];
      int issued = 0;
      phase_begin("random");
      for (int i = 0; i < 4; i++) stream_slots[i] = used_slots[i];
      while (issued < STREAM_OPS) begin
        int slot = stream_slots[$urandom_range(3)];
        int word = chance(75) ? $urandom_range(2) : $urandom_range(WORDS_PER_LINE - 1);
        int gap;

        if (victim_queue.size() == 0 && chance(2))
          victim_queue.push_back(victim_job_t
'{slot: stream_slots[$urandom_range(3)], learn: 1'b0});

        if (!slot_open(slot)) begin
          idle(1);
          continue;
        end
        if (chance(1) && free_fill_buffer() >= 0 && slot_quiet(slot)) begin
          int index = load_fill(random_line());
          issue_op(fill_op(random_shape_op(slot, word), index));
        end else if (chance(4)) begin
          issue_op(error_op(slot, word));
        end else begin
          issue_op(random_shape_op(slot, word));
        end
        issued++;

        gap = $urandom_range(99);
        if (gap < 55) gap = 0;
        else if (gap < 80) gap = 1;
        else if (gap < 90) gap = $urandom_range(3, 2);
        else gap = $urandom_range(8, 4);
        idle(gap);
      end
      drain_and_compare();
      require_every_spacing();
      require(phase_counts().mixed_sources > 0, "an op taking its lanes from different stages");
      require(phase_counts().cmp_fail > 0, "a failed compare-and-swap");
      require(phase_counts().fills > 0, "a fill");
      phase_end();
    endtask

    // PHASE: RESET UNDER TRAFFIC
    // Slots whose writes were all made before the reset keep their data and are
    // compared at the end. The others are read back and learned.
    task phase_reset();
      int slot = used_slots[2];
      phase_begin("reset");
      for (int i = 0; i < 40; i++)
        issue_op(random_shape_op(used_slots[i%3], $urandom_range(WORDS_PER_LINE - 1)));
      idle(7);
      for (int i = 0; i < 20; i++)
        issue_op(random_shape_op(used_slots[i%2], $urandom_range(WORDS_PER_LINE - 1)));

      rst_target = 1'b0;
      idle(4);

      // Op in the first cycle after reset
      rst_target = 1'b1;
      issue_op(random_op(slot, 0, SIZE_8B, 0));
      for (int i = 0; i < 30; i++) issue_op(random_shape_op(slot, $urandom_range(7)));
      wait_victims();
      for (int i = 0; i < 60; i++)
        issue_op(random_shape_op(used_slots[i%2], $urandom_range(WORDS_PER_LINE - 1)));
      drain_and_compare();
      phase_end();
    endtask

    // PHASE: FP ADD VALUES IN BOTH FORMATS
    // Each word is set with one 8-byte swap and then takes an FP add on every
    // lane or half, one cycle apart, so each add reads a forwarded value.
    task phase_fadd();
      int slot = used_slots[5];
      int word = 0;
      phase_begin("fadd");
      for (int format = 0; format < 2; format++) begin
        bit          bf16 = (format == 1);
        int          per_word = bf16 ? 4 : 2;
        int          bits = bf16 ? 16 : 32;
        logic [31:0] olds                    [$];
        logic [31:0] operands                [$];

        // Every pair of corners, then pairs of close values
        for (int first = 0; first < 16; first++) begin
          for (int second = 0; second < 16; second++) begin
            olds.push_back(fp_corner(bf16, first));
            operands.push_back(fp_corner(bf16, second));
          end
        end
        for (int i = 0; i < 400; i++) begin
          logic [31:0] old = fp_value(bf16, fp_corner(bf16, $urandom_range(15)));
          olds.push_back(old);
          operands.push_back(fp_close(bf16, old));
        end

        for (int first = 0; first < olds.size(); first += per_word) begin
          data_t value = random_data();
          for (int p = 0; p < per_word && first + p < olds.size(); p++)
          for (int i = 0; i < bits; i++) value[p*bits+i] = olds[first+p][i];
          issue_op(int_op(slot, word, SIZE_8B, 0, OP_SWAP, value));
          for (int p = 0; p < per_word && first + p < olds.size(); p++)
          issue_held(fadd_op(slot, word, bf16, p, operands[first+p]));
          word = (word + 1) % WORDS_PER_LINE;
        end
      end
      drain_and_compare();
      require(phase_counts().fadd >= 1300, "FP adds");
      require(phase_counts().fadd_bf16 >= 600, "BF16 adds");
      require(phase_counts().beside_fadd_lane > 0, "ops beside an FP add in its word");
      phase_end();
    endtask

    // PHASE: FP ADDS AND THEIR NEIGHBOURS
    task phase_fadd_lanes();
      int slot = used_slots[6];
      int other = used_slots[7];
      phase_begin("fadd_lanes");

      // One lane at distances from the end of the hold up
      for (int distance = FADD_HOLD + 1; distance <= 6; distance++) begin
        for (int shape = 0; shape < 6; shape++) begin
          bit bf16 = (shape < 4);
          int position = bf16 ? shape : shape - 4;
          int half = bf16 ? position / 2 : position;
          int word = $urandom_range(WORDS_PER_LINE - 1);

          // Chain of adds, then integer ops reading the lane
          for (int link = 0; link < 6; link++) begin
            issue_op(random_fadd_at(slot, word, bf16, position));
            idle(distance - 1);
          end
          issue_op(random_op(slot, word, SIZE_4B, half));
          issue_op(random_fadd_at(slot, word, bf16, position));
          idle(distance - 1);
          issue_op(random_op(slot, word, SIZE_8B, 0));
          issue_op(random_fadd_at(slot, word, bf16, position));
          idle(distance - 1);
          issue_op(int_op(slot, word, SIZE_4B, half, chance(50) ? OP_ADD : OP_SWAP, random_data()));
          idle(6);
        end
      end

      // Other lanes, words and slots one cycle apart
      for (int round = 0; round < 60; round++) begin
        int word = $urandom_range(WORDS_PER_LINE - 2);
        int lane = $urandom_range(3);
        case (round % 5)
          0: begin
            for (int pass = 0; pass < 3; pass++) begin
              for (int l = 0; l < LANES_PER_WORD; l++)
              issue_held(random_fadd_at(slot, word, 1'b1, l));
            end
          end
          1: begin
            issue_held(random_fadd_at(slot, word, 1'b0, 0));
            issue_held(random_op(slot, word, SIZE_4B, 1));
            issue_held(random_fadd_at(slot, word, 1'b0, 1));
            issue_held(random_fadd_at(slot, word, 1'b0, 0));
            issue_held(random_fadd_at(slot, word, 1'b1, 2));
            issue_held(random_op(slot, word, SIZE_8B, 0));
          end
          2: begin
            issue_held(random_fadd_at(slot, word, 1'b1, lane));
            issue_held(random_fadd_at(slot, word + 1, 1'b1, lane));
            issue_held(random_op(slot, word + 1 - lane % 2, SIZE_8B, 0));
            issue_held(random_fadd_at(slot, word, 1'b0, lane % 2));
            issue_held(random_shape_op(slot, word + 1));
            issue_held(random_fadd_at(slot, word + 1, 1'b0, lane % 2));
          end
          3: begin
            issue_held(random_fadd_at(slot, word, 1'b1, lane));
            issue_held(random_fadd_at(other, word, 1'b1, lane));
            issue_held(random_op(other, word, SIZE_8B, 0));
            issue_held(random_op(slot, word, SIZE_8B, 0));
            issue_held(random_fadd_at(other, word, 1'b0, lane % 2));
          end
          default: begin
            issue_held(int_op(slot, word, SIZE_8B, 0, OP_SWAP, random_data()));
            issue_held(random_fadd_at(slot, word, 1'b1, lane));
            issue_held(int_op(slot, word, SIZE_4B, lane / 2, OP_ADD, random_data()));
            issue_held(random_fadd_at(slot, word, 1'b0, lane / 2));
            issue_held(random_fadd_at(slot, word, 1'b1, lane ^ 2));
          end
        endcase
        idle($urandom_range(6));
      end

      // Random ops on two words of one line, held only as the rule requires
      for (int i = 0; i < 800; i++) begin
        issue_held(random_mix_op(slot, 4 + $urandom_range(1), 50));
        if (chance(20)) idle($urandom_range(3, 1));
      end
      drain_and_compare();
      require(phase_counts().after_fadd >= 100, "ops on an FP add's lane right after its hold");
      require(phase_counts().beside_fadd_lane >= 100, "ops beside an FP add in its word");
      require(phase_counts().beside_fadd_word >= 20, "ops beside an FP add in its line");
      require(phase_counts().mixed_sources > 0, "an op taking its lanes from different stages");
      phase_end();
    endtask

    // PHASE: FP ADDS AS FILL HEADS
    task phase_fadd_fill();
      int slot = used_slots[3];
      int busy_slot = used_slots[0];
      phase_begin("fadd_fill");
      for (int shape = 0; shape < 12; shape++) begin
        bit         bf16 = (shape % 6 < 4);
        int         position = bf16 ? shape % 6 : shape % 6 - 4;
        int         word = $urandom_range(WORDS_PER_LINE - 1);
        line_data_t line = random_line();
        int         index;
        while (!slot_quiet(slot)) idle(1);
        index = load_fill(line);
        issue_op(fill_op(
                 fadd_op(
                     slot,
                     word,
                     bf16,
                     position,
                     fp_value(
                         bf16, 32'(read_field(line, word, bf16 ? SIZE_2B : SIZE_4B, position)))
                 ),
                 index
                 ));

        // Traffic on the same word of another slot while the fill is in flight
        for (int i = 0; i < WRITE_DELAY; i++) issue_held(random_mix_op(busy_slot, word, 50));
        issue_held(random_fadd_at(slot, word, bf16, position));
        issue_held(random_mix_op(slot, word, 50));
        for (int w = 0; w < WORDS_PER_LINE; w++) issue_held(random_mix_op(slot, w, 50));
        idle(6);
      end
      drain_and_compare();
      require(phase_counts().fadd_fill == 12, "FP adds as fill heads");
      require(phase_counts().releases == phase_counts().fills, "one release per fill");
      phase_end();
    endtask

    // PHASE: LONG RANDOM STREAM WITH FP ADDS
    // An op the rule holds gives way to another candidate, as issue lets
    // another line go ahead.
    task phase_fadd_random();
      int stream_slots[4];
      int issued = 0;
      phase_begin("fadd_random");
      for (int i = 0; i < 4; i++) stream_slots[i] = used_slots[4+i];
      while (issued < STREAM_OPS) begin
        op_t op;
        bit  found = 1'b0;
        int  gap;

        if (victim_queue.size() == 0 && chance(2))
          victim_queue.push_back(victim_job_t
'{slot: stream_slots[$urandom_range(3)], learn: 1'b0});

        for (int attempt = 0; attempt < 3 && !found; attempt++) begin
          int slot = stream_slots[$urandom_range(3)];
          int word = chance(75) ? $urandom_range(1) : $urandom_range(WORDS_PER_LINE - 1);
          if (!slot_open(slot)) continue;
          if (chance(1) && free_fill_buffer() >= 0 && slot_quiet(slot))
            op = fill_op(random_mix_op(slot, word, 40), load_fill(random_line()));
          else if (chance(4)) op = error_op(slot, word);
          else op = random_mix_op(slot, word, 40);
          found = fadd_free(op);
        end
        if (!found) begin
          idle(1);
          continue;
        end
        issue_op(op);
        issued++;

        gap = $urandom_range(99);
        if (gap < 60) gap = 0;
        else if (gap < 85) gap = 1;
        else if (gap < 93) gap = $urandom_range(3, 2);
        else gap = $urandom_range(8, 4);
        idle(gap);
      end
      drain_and_compare();
      require_every_spacing();
      require(phase_counts().fadd >= 1000, "FP adds");
      require(phase_counts().after_fadd > 0, "ops on an FP add's lane right after its hold");
      require(phase_counts().beside_fadd_lane > 0, "ops beside an FP add in its word");
      require(phase_counts().beside_fadd_word > 0, "ops beside an FP add in its line");
      require(phase_counts().mixed_sources > 0, "an op taking its lanes from different stages");
      require(phase_counts().fills > 0, "a fill");
      phase_end();
    endtask

    // MAIN SEQUENCE
    task run(int seed);
      process::self().srandom(seed);
      $display("exec unit testbench, seed %0d", seed);
      for (int i = 0; i < FILL_BUFS; i++) begin
        vif.fill_mem[i] = random_line();
        fill_busy[i] = 1'b0;
      end

      // Reset with junk on the inputs. The first rising edge comes before any
      // check, because the flops may power up with either reset phase.
      rst_target = 1'b0;
      vif.rst_ni = 1'b0;
      @(posedge vif.clk_i);
      idle(5);

      phase_init();
      phase_alu();
      phase_cas();
      phase_spacing();
      phase_lanes();
      phase_fill();
      phase_error();
      phase_victim();
      phase_random();
      phase_fadd();
      phase_fadd_lanes();
      phase_fadd_fill();
      phase_fadd_random();
      phase_reset();

      finished = 1'b1;
      $display("TEST PASSED exec_unit");
    endtask
  endclass

endpackage
