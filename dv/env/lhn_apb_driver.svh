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
  int                        waits;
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
  longint            release_cycle;
  bit                in_reset;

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
    in_reset     = 1'b1;
  endfunction

  // A setup phase in the cycle after the edge that ends reset meets the
  // registers' own reset and takes exactly one wait state. Every later one
  // takes none.
  function int waits_due(lhn_apb_access a);
    return (a.setup_cycle <= release_cycle + 1) ? 1 : 0;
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
    if (vif.rst_n !== 1'b1) begin
      in_reset = 1'b1;
      return;
    end
    if (in_reset) release_cycle = lhn_clock::now;
    in_reset = 1'b0;
    if (cur != null && access_phase) begin
      if (vif.pready !== 1'b1) begin
        wait_states++;
        if (wait_states > waits_due(cur)) begin
          lhn_log::error($sformatf("APB access to %03h set up %0d cycles after reset waits %0d cycles, expected %0d",
                                   cur.addr, cur.setup_cycle - release_cycle, wait_states, waits_due(cur)));
        end
        return;
      end
      if (wait_states < waits_due(cur)) begin
        lhn_log::error($sformatf("APB access to %03h set up in the cycle after reset ended took no wait state",
                                 cur.addr));
      end
      cur.waits      = wait_states;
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
