// APB4 MASTER
class sys_apb_xfer;
  bit        write;
  bit [11:0] addr;
  bit [31:0] wdata;
  bit [31:0] rdata;
  bit        slverr;
  bit        done;
endclass

class sys_apb_driver;
  string              name;
  sys_apb_xfer        queue   [$];
  sys_apb_xfer        current;
  bit                 access;

  logic        [11:0] paddr;
  logic               psel;
  logic               penable;
  logic               pwrite;
  logic        [31:0] pwdata;

  function new(string name);
    this.name = name;
    paddr = '0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    pwdata = '0;
  endfunction

  function sys_apb_xfer push(bit write, bit [11:0] addr, bit [31:0] wdata);
    sys_apb_xfer xfer = new();
    xfer.write = write;
    xfer.addr  = addr;
    xfer.wdata = wdata;
    queue.push_back(xfer);
    return xfer;
  endfunction

  function void drive();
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
    psel = 1'b1;
    paddr = current.addr;
    pwrite = current.write;
    pwdata = current.wdata;
  endfunction

  function void sample (logic pready, logic [31:0] prdata, logic pslverr);
    if (current == null || !access || !pready) return;
    current.rdata = prdata;
    current.slverr = pslverr;
    current.done = 1'b1;
    current = null;
  endfunction
endclass
