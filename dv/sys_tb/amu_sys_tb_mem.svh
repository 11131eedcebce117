// MEMORY MODEL
// A read takes the line as it is in the cycle its MRD is valid and a write
// changes it in the cycle its MWR is valid, so one line keeps the order of
// the cycles of valid. Answers follow MEM_LATENCY cycles later.
class sys_mem;
  typedef struct {
    int unsigned   due;
    hn_mrsp_flit_t flit;
  } answer_t;

  line_data_t    contents                                         [ line_addr_t];
  answer_t       answers                                          [           $];
  bit            read_busy                                        [MAX_TRACKERS];
  bit            slot_busy                                        [ 1 << SLOT_W];
  int unsigned   trackers;
  int unsigned   write_slots;
  sys_ref        ref_model;

  // credits
  bit            link_seen;
  int unsigned   mrsp_held;  // MRSP credits the home node gave us
  int unsigned   mrd_owed;
  int unsigned   mwr_owed;
  int unsigned   mrd_lent;  // MRD credits the home node holds
  int unsigned   mwr_lent;

  int unsigned   reads;
  int unsigned   writes;

  logic          mrd_credit;
  logic          mwr_credit;
  logic          mrsp_valid;
  hn_mrsp_flit_t mrsp_flit;

  function new(int unsigned trackers, int unsigned write_slots, sys_ref ref_model);
    this.trackers = trackers;
    this.write_slots = write_slots;
    this.ref_model = ref_model;
    mrd_credit = 1'b0;
    mwr_credit = 1'b0;
    mrsp_valid = 1'b0;
    mrsp_flit = '0;
  endfunction

  function line_data_t read(line_addr_t line);
    if (contents.exists(line)) return contents[line];
    return initial_line(line);
  endfunction

  function void schedule(int unsigned due, hn_mrsp_flit_t flit);
    answer_t answer;
    int idx = answers.size();
    answer.due  = due;
    answer.flit = flit;
    while (idx > 0 && answers[idx-1].due > due) idx--;
    answers.insert(idx, answer);
  endfunction

  function bit idle();
    return answers.size() == 0;
  endfunction

  function void drive(int unsigned cycle);
    mrd_credit = 1'b0;
    mwr_credit = 1'b0;
    mrsp_valid = 1'b0;
    if (!link_seen) return;
    if (mrd_owed > 0) begin
      mrd_owed--;
      mrd_credit = 1'b1;
    end
    if (mwr_owed > 0) begin
      mwr_owed--;
      mwr_credit = 1'b1;
    end
    if (mrsp_held > 0 && answers.size() > 0 && answers[0].due <= cycle) begin
      answer_t answer = answers.pop_front();
      mrsp_held--;
      mrsp_valid = 1'b1;
      mrsp_flit  = answer.flit;
      if (answer.flit.kind == MRSP_READ_DATA) read_busy[answer.flit.tag] = 1'b0;
      else slot_busy[slot_t'(answer.flit.tag)] = 1'b0;
    end
  endfunction

  function void sample (int unsigned cycle, bit link_up, logic mrd_valid, hn_mrd_flit_t mrd_flit,
                        logic mwr_valid, hn_mwr_flit_t mwr_flit, logic mrsp_credit);
    if (link_up && !link_seen) begin
      link_seen = 1'b1;
      mrd_owed  = MEM_ENTRIES;
      mwr_owed  = MEM_ENTRIES;
    end
    if (mrsp_credit) begin
      if (!link_seen) tb_fail($sformatf("cycle %0d: MRSP credit before link-up", cycle));
      mrsp_held++;
      if (mrsp_held > MRSP_CREDITS)
        tb_fail($sformatf("cycle %0d: %0d MRSP credits held", cycle, mrsp_held));
    end
    if (mrd_valid && mwr_valid && mrd_flit.line_addr == mwr_flit.line_addr)
      tb_fail($sformatf("cycle %0d: MRD and MWR of line %h in one cycle", cycle, mrd_flit.line_addr
              ));
    if (mwr_valid) begin
      hn_mrsp_flit_t ack = '0;
      line_data_t value = merge_bytes(read(mwr_flit.line_addr), mwr_flit.mask, mwr_flit.data);
      if (mwr_lent == 0) tb_fail($sformatf("cycle %0d: MWR without a credit", cycle));
      mwr_lent--;
      mwr_owed++;
      if (int'(mwr_flit.tag) >= int'(write_slots) || slot_busy[mwr_flit.tag])
        tb_fail(
            $sformatf(
            "cycle %0d: MWR on write slot %0d, which is out of range or busy", cycle, mwr_flit.tag
            ));
      slot_busy[mwr_flit.tag] = 1'b1;
      contents[mwr_flit.line_addr] = value;
      writes++;
      ref_model.on_mwr(cycle, mwr_flit.line_addr, mwr_flit.mask, mwr_flit.data);
      ack.kind = MRSP_WRITE_ACK;
      ack.tag  = trk_t'(mwr_flit.tag);
      schedule(cycle + MEM_LATENCY, ack);
      tb_trace(cycle, $sformatf(
               "MWR line %h slot %0d mask %h", mwr_flit.line_addr, mwr_flit.tag, mwr_flit.mask));
    end
    if (mrd_valid) begin
      hn_mrsp_flit_t data = '0;
      if (mrd_lent == 0) tb_fail($sformatf("cycle %0d: MRD without a credit", cycle));
      mrd_lent--;
      mrd_owed++;
      if (int'(mrd_flit.tag) >= int'(trackers) || read_busy[mrd_flit.tag])
        tb_fail($sformatf(
                "cycle %0d: MRD on tag %0d, which is out of range or busy", cycle, mrd_flit.tag));
      read_busy[mrd_flit.tag] = 1'b1;
      reads++;
      data.kind = MRSP_READ_DATA;
      data.tag  = mrd_flit.tag;
      data.data = read(mrd_flit.line_addr);
      schedule(cycle + MEM_LATENCY, data);
      tb_trace(cycle, $sformatf("MRD line %h tag %0d", mrd_flit.line_addr, mrd_flit.tag));
    end

    // credits given now count from the next cycle
    if (mrd_credit) mrd_lent++;
    if (mwr_credit) mwr_lent++;
  endfunction
endclass
