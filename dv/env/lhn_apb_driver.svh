// -----------------------------------------------------------------------------
// lhn_apb_driver.svh
// APB4 register accesses and interrupt monitor
// -----------------------------------------------------------------------------

class lhn_apb_access;
  bit                        write;
  bit [APB_ADDR_WIDTH-1:0]   addr;
  bit [APB_DATA_WIDTH-1:0]   wdata;
  bit [APB_DATA_WIDTH-1:0]   rdata;
  bit                        slverr;
  bit                        done;
  longint                    setup_cycle;
  longint                    done_cycle;
endclass

class lhn_apb_driver;

  virtual lhn_apb_if vif;
  lhn_apb_access     queue[$];
  lhn_apb_access     cur;
  bit                access_phase;
  longint            accesses;
  longint            irq_rises;
  bit                irq_q;
  int                wait_states;

  function new(virtual lhn_apb_if link);
    vif = link;
    reset();
  endfunction

  function void reset();
    queue.delete();
    cur          = null;
    access_phase = 1'b0;
    irq_q        = 1'b0;
    wait_states  = 0;
  endfunction

  function lhn_apb_access post(bit write, bit [APB_ADDR_WIDTH-1:0] addr, bit [APB_DATA_WIDTH-1:0] wdata);
    lhn_apb_access a;
    a       = new();
    a.write = write;
    a.addr  = addr;
    a.wdata = wdata;
    queue.push_back(a);
    return a;
  endfunction

  function bit idle();
    return cur == null && queue.size() == 0;
  endfunction

  function void drive();
    if (vif.rst_n !== 1'b1 || !lhn_clock::active) begin
      vif.psel    = 1'b0;
      vif.penable = 1'b0;
      vif.pwrite  = 1'b0;
      vif.paddr   = '0;
      vif.pwdata  = '0;
      vif.pstrb   = '0;
      vif.pprot   = '0;
      return;
    end
    if (cur != null && !access_phase) begin
      access_phase = 1'b1;
    end else if (cur == null && queue.size() > 0) begin
      cur             = queue.pop_front();
      cur.setup_cycle = lhn_clock::now;
      access_phase    = 1'b0;
    end
    vif.psel    = cur != null;
    vif.penable = cur != null && access_phase;
    if (cur != null) begin
      vif.pwrite = cur.write;
      vif.paddr  = cur.addr;
      vif.pwdata = cur.wdata;
      vif.pstrb  = '1;
      vif.pprot  = '0;
    end
  endfunction

  function void sample();
    if (vif.irq === 1'b1 && !irq_q) irq_rises++;
    irq_q = vif.irq === 1'b1;
    if (vif.rst_n !== 1'b1) return;
    if (cur != null && access_phase) begin
      if (vif.pready !== 1'b1) begin
        wait_states++;
        if (wait_states > 1) lhn_log::error($sformatf("APB access to %03h waits more than one cycle", cur.addr));
        return;
      end
      wait_states    = 0;
      cur.rdata      = vif.prdata;
      cur.slverr     = vif.pslverr === 1'b1;
      cur.done       = 1'b1;
      cur.done_cycle = lhn_clock::now;
      cur            = null;
      access_phase   = 1'b0;
      accesses++;
    end
  endfunction

endclass
