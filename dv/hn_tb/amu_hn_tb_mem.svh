// MEMORY MODEL
// Reads take the line as it is in the cycle the MRD flit is valid, and writes
// change it in the cycle the MWR flit is valid, so requests to one line keep
// their order. Answers of different lines may pass each other.
class hn_mem;
  typedef struct {
    int unsigned   due;
    hn_mrsp_flit_t flit;
    bit            stray;  // write ack of a slot with no write outstanding
  } answer_t;

  int unsigned  read_latency = 60;
  int unsigned  write_latency = 60;
  int unsigned  jitter = 0;
  int unsigned  trackers;
  int unsigned  write_slots;
  line_data_t   contents[line_addr_t];
  answer_t      answers[$];
  bit           read_busy[MAX_TRACKERS];
  line_addr_t   read_line[MAX_TRACKERS];
  bit           slot_busy[1 << SLOT_W];
  line_addr_t   slot_line[1 << SLOT_W];
  int unsigned  read_errors[line_addr_t];  // reads of the line still to fail
  int unsigned  write_errors[line_addr_t];
  int unsigned  read_errors_sent;
  int unsigned  write_errors_sent;
  int unsigned  slots_in_use;
  int unsigned  slots_peak;
  hn_tx_credits mrsp_credits;
  hn_ref        ref_model;

  logic         mrsp_valid;
  hn_mrsp_flit_t mrsp_flit;

  function new(int unsigned trackers, int unsigned write_slots);
    this.trackers = trackers;
    this.write_slots = write_slots;
    mrsp_credits = new("MRSP", MRSP_CREDITS);
    mrsp_valid = 1'b0;
    mrsp_flit = '0;
  endfunction

  function line_data_t read(line_addr_t line);
    if (contents.exists(line)) return contents[line];
    return initial_line(line);
  endfunction

  function void schedule(int unsigned latency, hn_mrsp_flit_t flit);
    answer_t answer;
    int idx;
    answer.due = latency + urange(0, jitter);
    answer.flit = flit;
    answer.stray = 1'b0;
    idx = answers.size();
    while (idx > 0 && answers[idx-1].due > answer.due) idx--;
    answers.insert(idx, answer);
  endfunction

  function void on_mrd(int unsigned cycle, hn_mrd_flit_t flit);
    hn_mrsp_flit_t answer;
    if (flit.tag >= trackers) tb_fail($sformatf("MRD tag %0d is not a tracker, cycle %0d", flit.tag, cycle));
    if (read_busy[flit.tag])
      tb_fail($sformatf("MRD tag %0d reused before its data came back, cycle %0d", flit.tag, cycle));
    read_busy[flit.tag] = 1'b1;
    read_line[flit.tag] = flit.line_addr;
    answer.kind = MRSP_READ_DATA;
    answer.tag = flit.tag;
    answer.error = 1'b0;
    answer.data = read(flit.line_addr);
    if (read_errors.exists(flit.line_addr) && read_errors[flit.line_addr] > 0) begin
      read_errors[flit.line_addr]--;
      answer.error = 1'b1;
      answer.data = random_line();
      begin
        hn_line_ref rec = ref_model.get(flit.line_addr);
        rec.read_errors++;
      end
    end
    schedule(cycle + read_latency, answer);
    tb_trace(cycle, $sformatf("MRD tag %0d line %0h%s", flit.tag, flit.line_addr,
                              answer.error ? " (error)" : ""));
  endfunction

  function void on_mwr(int unsigned cycle, hn_mwr_flit_t flit);
    hn_mrsp_flit_t answer;
    if (flit.tag >= write_slots)
      tb_fail($sformatf("MWR tag %0d is not a write slot, cycle %0d", flit.tag, cycle));
    if (slot_busy[flit.tag])
      tb_fail($sformatf("MWR slot %0d reused before its ack, cycle %0d", flit.tag, cycle));
    slot_busy[flit.tag] = 1'b1;
    slot_line[flit.tag] = flit.line_addr;
    slots_in_use++;
    if (slots_in_use > slots_peak) slots_peak = slots_in_use;
    contents[flit.line_addr] = merge_bytes(read(flit.line_addr), flit.mask, flit.data);
    answer.kind = MRSP_WRITE_ACK;
    answer.tag = TRK_W'(flit.tag);
    answer.error = 1'b0;
    answer.data = random_line();
    if (write_errors.exists(flit.line_addr) && write_errors[flit.line_addr] > 0) begin
      write_errors[flit.line_addr]--;
      answer.error = 1'b1;
    end
    schedule(cycle + write_latency, answer);
    tb_trace(cycle, $sformatf("MWR slot %0d line %0h mask %0h%s", flit.tag, flit.line_addr, flit.mask,
                              answer.error ? " (error)" : ""));
  endfunction

  function void drive(int unsigned cycle, bit link_seen);
    mrsp_valid = 1'b0;
    mrsp_flit = {$urandom(), random_line()};
    if (!link_seen || answers.size() == 0 || answers[0].due > cycle || mrsp_credits.held == 0) return;
    void'(mrsp_credits.take());
    mrsp_valid = 1'b1;
    mrsp_flit = answers[0].flit;
    if (answers.pop_front().stray) return;
    if (mrsp_flit.error) begin
      if (mrsp_flit.kind == MRSP_READ_DATA) read_errors_sent++;
      else write_errors_sent++;
    end
    if (mrsp_flit.kind == MRSP_READ_DATA) begin
      read_busy[mrsp_flit.tag] = 1'b0;
    end else begin
      slot_busy[mrsp_flit.tag] = 1'b0;
      slots_in_use--;
    end
  endfunction

  function void stray_ack(int unsigned cycle, slot_t slot);
    answer_t answer;
    if (slot_busy[slot]) tb_fail($sformatf("stray write ack for slot %0d, which has a write outstanding", slot));
    answer.due = cycle;
    answer.flit.kind = MRSP_WRITE_ACK;
    answer.flit.tag = TRK_W'(slot);
    answer.flit.error = 1'b0;
    answer.flit.data = random_line();
    answer.stray = 1'b1;
    answers.push_front(answer);
  endfunction

  function int unsigned pending();
    return answers.size();
  endfunction

  // A reset of the home node drops every answer in flight, and memory keeps what was written
  function void reset();
    answers.delete();
    foreach (read_busy[i]) read_busy[i] = 1'b0;
    foreach (slot_busy[i]) slot_busy[i] = 1'b0;
    slots_in_use = 0;
    mrsp_credits.link_fall();
  endfunction
endclass
