// APB4 MASTER
class hn_apb_xfer;
  bit          write;
  bit   [11:0] addr;
  bit   [31:0] wdata;
  bit   [31:0] rdata;
  bit          slverr;
  bit          done;
  int unsigned start_cycle;
  int unsigned end_cycle;
endclass

class hn_apb_driver;
  hn_apb_xfer        queue [$];
  hn_apb_xfer        current;
  bit                access;

  logic       [11:0] paddr;
  logic              psel;
  logic              penable;
  logic              pwrite;
  logic       [31:0] pwdata;
  logic       [ 3:0] pstrb;
  logic       [ 2:0] pprot;

  function new();
    paddr = '0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    pwdata = '0;
    pstrb = '1;
    pprot = '0;
  endfunction

  function hn_apb_xfer push(bit write, bit [11:0] addr, bit [31:0] wdata);
    hn_apb_xfer xfer = new();
    xfer.write = write;
    xfer.addr  = addr;
    xfer.wdata = wdata;
    queue.push_back(xfer);
    return xfer;
  endfunction

  function void drive(int unsigned cycle);
    if (current != null) begin
      penable = 1'b1;
      access  = 1'b1;
      return;
    end
    psel = 1'b0;
    penable = 1'b0;
    access = 1'b0;
    if (queue.size() == 0) return;
    current = queue.pop_front();
    current.start_cycle = cycle;
    psel = 1'b1;
    paddr = current.addr;
    pwrite = current.write;
    pwdata = current.write ? current.wdata : $urandom();
    // PSTRB is ignored by the home node, so it is random on writes too
    pstrb = 4'($urandom());
    pprot = 3'($urandom());
  endfunction

  function void sample(int unsigned cycle, logic pready, logic [31:0] prdata, logic pslverr);
    if (current == null || !access || !pready) return;
    current.rdata = prdata;
    current.slverr = pslverr;
    current.end_cycle = cycle;
    current.done = 1'b1;
    current = null;
  endfunction

  function void abort();
    foreach (queue[i]) queue[i].done = 1'b1;
    queue.delete();
    if (current != null) current.done = 1'b1;
    current = null;
    psel = 1'b0;
    penable = 1'b0;
  endfunction
endclass
