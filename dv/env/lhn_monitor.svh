// -----------------------------------------------------------------------------
// lhn_monitor.svh
// Requester link monitor feeding the reference home
// -----------------------------------------------------------------------------

class lhn_monitor;

  virtual lhn_rn_if rn[NUM_REQ_PORTS];
  lhn_ref_home      ref_home;

  // DAT out beats per port, for the throughput target
  longint           dato_beats[NUM_REQ_PORTS];
  longint           dato_total;
  longint           snoops;
  longint           requests;

  function new(lhn_ref_home home);
    ref_home = home;
  endfunction

  // Messages of one edge, requests first and the requesters' answers last, so
  // that a cause is always seen before its effect
  function void sample();
    foreach (rn[p]) begin
      if (rn[p].rn_hn_req_valid === 1'b1) begin
        requests++;
        ref_home.on_req(p, rn[p].rn_hn_req);
      end
    end
    foreach (rn[p]) begin
      if (rn[p].hn_rn_snp_valid === 1'b1 && rn[p].rn_hn_snp_ready === 1'b1) begin
        snoops++;
        ref_home.on_snp(p, rn[p].hn_rn_snp);
      end
    end
    foreach (rn[p]) begin
      if (rn[p].hn_rn_rsp_valid === 1'b1 && rn[p].rn_hn_rsp_ready === 1'b1) ref_home.on_rspo(p, rn[p].hn_rn_rsp);
    end
    foreach (rn[p]) begin
      if (rn[p].hn_rn_dat_valid === 1'b1 && rn[p].rn_hn_dat_ready === 1'b1) begin
        dato_beats[p]++;
        dato_total++;
        ref_home.on_dato(p, rn[p].hn_rn_dat);
      end
    end
    foreach (rn[p]) begin
      if (rn[p].rn_hn_rsp_valid === 1'b1) ref_home.on_rspi(p, rn[p].rn_hn_rsp);
    end
    foreach (rn[p]) begin
      if (rn[p].rn_hn_dat_valid === 1'b1) ref_home.on_dati(p, rn[p].rn_hn_dat);
    end
  endfunction

endclass
