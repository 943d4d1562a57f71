// -----------------------------------------------------------------------------
// lhn_grant_checker.svh
// Credit grant order checks at the requester ports
// -----------------------------------------------------------------------------

// One request of a port to a slice, from its first acceptance until it is
// granted or known never to have been retried
class lhn_grant_rec;
  int     port;
  int     txn_id;
  int     slice;
  int     cls;
  longint stamp;
  longint last_accept;
  bit     retried;
  bit     granted;
  bit     resolved;
  longint retry_cycle;
  longint grant_cycle;

  // Cycle by which the slice must have sent its grant, if it was retried,
  // and the grant that showed it
  longint due;
  int     due_port;
  longint due_stamp;

  // Why the request counts as not retried
  string  why;

  function string str();
    return $sformatf("port %0d txn %0d (slice %0d class %0d, accepted at cycle %0d)", port, txn_id, slice, cls,
                     stamp);
  endfunction
endclass

class lhn_grant_checker;

  virtual lhn_rn_if rn[NUM_REQ_PORTS];
  lhn_ref_home      ref_home;

  lhn_grant_rec     by_id[NUM_REQ_PORTS][NUM_TXN_IDS];

  // Open requests of each slice and class in first-retry order, which is
  // acceptance order, equal cycles lower port first
  lhn_grant_rec     open_q[NUM_SLICES][2][$];

  // Retried requests of each port waiting for a grant, in RETRY order
  lhn_grant_rec     wait_q[NUM_REQ_PORTS][NUM_SLICES][2][$];

  // Grants as they reached the ports, for the tests
  longint           grant_cycle[$];
  int               grant_port[$];
  int               grant_slice[$];
  int               grant_cls[$];

  // Counts
  longint           grants;
  longint           dues;
  longint           due_checks;
  longint           order_checks;

  function new(lhn_ref_home home);
    ref_home = home;
    reset();
  endfunction

  function void reset();
    foreach (by_id[p, i]) by_id[p][i] = null;
    foreach (open_q[s, c]) open_q[s][c].delete();
    foreach (wait_q[p, s, c]) wait_q[p][s][c].delete();
    grant_cycle.delete();
    grant_port.delete();
    grant_slice.delete();
    grant_cls.delete();
  endfunction

  function void fail(string msg);
    lhn_log::error($sformatf("grant order: %0s", msg));
  endfunction

  function void resolve(lhn_grant_rec rec, string why);
    if (rec.resolved) return;
    rec.resolved = 1'b1;
    rec.why      = why;
    foreach (open_q[rec.slice][rec.cls][i]) begin
      if (open_q[rec.slice][rec.cls][i] == rec) begin
        open_q[rec.slice][rec.cls].delete(i);
        break;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Messages of one edge
  // ---------------------------------------------------------------------------

  // Called after the reference home has seen the edge, whose records tell a
  // new legal request from one that the port refuses
  function void sample();
    foreach (rn[p]) begin
      if (rn[p].rn_hn_req_valid === 1'b1) on_req(p, rn[p].rn_hn_req);
    end
    foreach (rn[p]) begin
      if (rn[p].hn_rn_rsp_valid === 1'b1 && rn[p].rn_hn_rsp_ready === 1'b1) on_rspo(p, rn[p].hn_rn_rsp);
    end
    foreach (rn[p]) begin
      if (rn[p].hn_rn_dat_valid === 1'b1 && rn[p].rn_hn_dat_ready === 1'b1) on_dato(p, rn[p].hn_rn_dat);
    end
  endfunction

  function void on_req(int port, lhn_req_t req);
    lhn_ref_txn   t;
    lhn_grant_rec rec;
    int           id;
    id  = int'(req.txn_id);
    rec = by_id[port][id];
    if (req.resend) begin
      if (rec != null && rec.granted) rec.last_accept = lhn_clock::now;
      return;
    end
    t = ref_home.by_id[port][id];
    if (t == null || t.first_stamp != lhn_clock::now || t.resent) return;
    if (rec != null) resolve(rec, "its txn_id was reused");
    rec             = new();
    rec.port        = port;
    rec.txn_id      = id;
    rec.slice       = lhn_slice_of_line(t.line);
    rec.cls         = lhn_is_eviction(t.op) ? int'(CLASS_EVICT) : int'(CLASS_GENERAL);
    rec.stamp       = lhn_clock::now;
    rec.last_accept = lhn_clock::now;
    rec.due         = -1;
    by_id[port][id] = rec;
    open_q[rec.slice][rec.cls].push_back(rec);
  endfunction

  // A message of slice sent toward port after cycle sent_after. The slice
  // keeps its order toward each port, so every RETRY and CRD_GRANT that it
  // had sent by then to this port has arrived already.
  function void later_message(int port, int slice, longint sent_after, string what);
    for (int i = 0; i < NUM_TXN_IDS; i++) begin
      lhn_grant_rec o;
      o = by_id[port][i];
      if (o == null || o.resolved || o.slice != slice || o.due < 0 || o.due > sent_after) continue;

      // A grant may arrive late, but not behind a message sent after it
      due_checks++;
      if (!o.retried) begin
        resolve(o, $sformatf("%0s arrived first", what));
      end else begin
        fail($sformatf("%0s reached port %0d before the CRD_GRANT of %0s, which the slice had sent by cycle %0d, when port %0d received the grant of the request accepted at cycle %0d",
                       what, port, o.str(), o.due, o.due_port, o.due_stamp));
        resolve(o, "reported");
      end
    end
  endfunction

  function void on_rspo(int port, lhn_rspo_t msg);
    lhn_grant_rec rec;
    int           slice;
    int           cls;
    string        what;
    if (msg.opcode == RSPO_CRD_GRANT) begin
      on_grant(port, int'(msg.slice), int'(msg.retry_class));
      return;
    end
    rec = by_id[port][int'(msg.txn_id)];
    if (rec == null) return;
    what = $sformatf("%0s for txn %0d accepted at cycle %0d", msg.opcode.name(), msg.txn_id, rec.last_accept);
    case (msg.opcode)
      RSPO_RETRY: begin
        slice = int'(msg.slice);
        cls   = int'(msg.retry_class);
        if (rec.retried || rec.granted || slice != rec.slice || cls != rec.cls) return;
        later_message(port, slice, rec.last_accept, what);

        // Older requests of this port to the slice and class came first
        for (int i = 0; i < NUM_TXN_IDS; i++) begin
          lhn_grant_rec o;
          o = by_id[port][i];
          if (o == null || o == rec || o.resolved || o.retried || o.slice != slice || o.cls != cls ||
              o.stamp > rec.stamp) continue;
          order_checks++;
          resolve(o, $sformatf("the RETRY of younger txn %0d arrived first", rec.txn_id));
        end
        if (rec.resolved) begin
          fail($sformatf("RETRY of %0s arrived after %0s", rec.str(), rec.why));
          return;
        end
        rec.retried     = 1'b1;
        rec.retry_cycle = lhn_clock::now;
        wait_q[port][slice][cls].push_back(rec);
      end
      RSPO_COMP, RSPO_COMP_FAIL, RSPO_WR_GO: begin
        later_message(port, int'(msg.htid[HTID_WIDTH-1-:SLICE_ID_WIDTH]), rec.last_accept, what);
        if (!rec.retried) resolve(rec, $sformatf("it was answered %0s", msg.opcode.name()));
      end
      // ERROR may come from the port itself, so it orders nothing
      default: if (!rec.retried) resolve(rec, "it was answered ERROR");
    endcase
  endfunction

  function void on_dato(int port, lhn_dat_t dat);
    lhn_grant_rec rec;
    if (dat.opcode != DAT_READ && dat.opcode != DAT_FWD) return;
    rec = by_id[port][int'(dat.txn_id)];
    if (rec != null && !rec.retried) resolve(rec, "its data arrived");
  endfunction

  // The grant is for the port's oldest retried request of the slice and
  // class. Every older retried request of the slice and class has been
  // granted by now, wherever its grant still is.
  function void on_grant(int port, int slice, int cls);
    lhn_grant_rec rec;
    grants++;
    grant_cycle.push_back(lhn_clock::now);
    grant_port.push_back(port);
    grant_slice.push_back(slice);
    grant_cls.push_back(cls);

    // A grant with no retried request is reported by the reference home
    if (wait_q[port][slice][cls].size() == 0) return;
    rec             = wait_q[port][slice][cls].pop_front();
    rec.granted     = 1'b1;
    rec.grant_cycle = lhn_clock::now;
    if (rec.resolved) return;
    foreach (open_q[slice][cls][i]) begin
      lhn_grant_rec o;
      o = open_q[slice][cls][i];
      if (o == rec) break;
      if (o.granted || o.due >= 0) continue;
      o.due       = lhn_clock::now;
      o.due_port  = port;
      o.due_stamp = rec.stamp;
      dues++;
    end
    resolve(rec, "granted");
  endfunction

  function void report();
    $display("grant order: %0d credit grants, %0d older requests found granted, %0d later messages checked, %0d RETRY orders checked",
             grants, dues, due_checks, order_checks);
  endfunction

endclass
