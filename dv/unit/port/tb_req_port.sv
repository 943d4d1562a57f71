// -----------------------------------------------------------------------------
// tb_req_port.sv
// Requester port test with link and slice models
// -----------------------------------------------------------------------------

// Model tasks take whole messages and read only the fields they need
/* verilator lint_off UNUSEDSIGNAL */

module tb_req_port;
  import lhn_pkg::*;

  localparam int WatchdogCycles = 4000;
  localparam int CycleLimit = 400000;
  localparam int LiveEntries = 32;
  localparam int PortId = 5;

  localparam logic [7:0] CauseBadOpcode = 8'h01;
  localparam logic [7:0] CauseReadOncePort = 8'h02;
  localparam logic [7:0] CauseBadAtomicOp = 8'h03;
  localparam logic [7:0] CauseAtomicAlign = 8'h04;
  localparam logic [7:0] CauseTxnIdReuse = 8'h05;
  localparam logic [7:0] CauseResendNoRetry = 8'h06;
  localparam logic [7:0] CauseDatUnexpected = 8'h07;
  localparam logic [7:0] CauseAckUnexpected = 8'h08;

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT
  // ---------------------------------------------------------------------------

  logic                             clk;
  logic                             rst_n;
  logic                             init_done;
  logic           [STAMP_WIDTH-1:0] stamp;
  int unsigned                      cycle;

  logic                             rn_hn_req_valid;
  lhn_req_t                         rn_hn_req;
  logic                             hn_rn_req_credit;
  logic                             rn_hn_rsp_valid;
  lhn_rspi_t                        rn_hn_rsp;
  logic                             hn_rn_rsp_credit;
  logic                             rn_hn_dat_valid;
  lhn_dat_t                         rn_hn_dat;
  logic                             hn_rn_dat_credit;
  logic                             hn_rn_snp_valid;
  lhn_snp_t                         hn_rn_snp;
  logic                             rn_hn_snp_ready;
  logic                             hn_rn_rsp_valid;
  lhn_rspo_t                        hn_rn_rsp;
  logic                             rn_hn_rsp_ready;
  logic                             hn_rn_dat_valid;
  lhn_dat_t                         hn_rn_dat;
  logic                             rn_hn_dat_ready;

  logic           [ NUM_SLICES-1:0] port_fab_req_valid;
  lhn_req_msg_t   [ NUM_SLICES-1:0] port_fab_req;
  logic           [ NUM_SLICES-1:0] fab_port_req_ready;
  logic                             port_fab_rspi_valid;
  lhn_rspi_msg_t                    port_fab_rspi;
  logic                             fab_port_rspi_ready;
  logic                             port_fab_dati_valid;
  lhn_dati_msg_t                    port_fab_dati;
  logic                             fab_port_dati_ready;
  logic                             fab_port_snp_valid;
  lhn_snp_t                         fab_port_snp;
  logic                             port_fab_snp_ready;
  logic                             fab_port_rspo_valid;
  lhn_rspo_t                        fab_port_rspo;
  logic                             port_fab_rspo_ready;
  logic                             fab_port_dato_valid;
  lhn_dat_t                         fab_port_dato;
  logic                             port_fab_dato_ready;
  lhn_ras_event_t                   port_cfg_event;
  logic           [            1:0] port_cfg_event_count;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  assign stamp = STAMP_WIDTH'(cycle);

  lhn_req_port u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .strap_port_id       (PORT_ID_WIDTH'(PortId)),
      .cfg_port_init_done  (init_done),
      .fab_port_stamp      (stamp),
      .rn_hn_req_valid     (rn_hn_req_valid),
      .rn_hn_req           (rn_hn_req),
      .hn_rn_req_credit    (hn_rn_req_credit),
      .rn_hn_rsp_valid     (rn_hn_rsp_valid),
      .rn_hn_rsp           (rn_hn_rsp),
      .hn_rn_rsp_credit    (hn_rn_rsp_credit),
      .rn_hn_dat_valid     (rn_hn_dat_valid),
      .rn_hn_dat           (rn_hn_dat),
      .hn_rn_dat_credit    (hn_rn_dat_credit),
      .hn_rn_snp_valid     (hn_rn_snp_valid),
      .hn_rn_snp           (hn_rn_snp),
      .rn_hn_snp_ready     (rn_hn_snp_ready),
      .hn_rn_rsp_valid     (hn_rn_rsp_valid),
      .hn_rn_rsp           (hn_rn_rsp),
      .rn_hn_rsp_ready     (rn_hn_rsp_ready),
      .hn_rn_dat_valid     (hn_rn_dat_valid),
      .hn_rn_dat           (hn_rn_dat),
      .rn_hn_dat_ready     (rn_hn_dat_ready),
      .port_fab_req_valid  (port_fab_req_valid),
      .port_fab_req        (port_fab_req),
      .fab_port_req_ready  (fab_port_req_ready),
      .port_fab_rspi_valid (port_fab_rspi_valid),
      .port_fab_rspi       (port_fab_rspi),
      .fab_port_rspi_ready (fab_port_rspi_ready),
      .port_fab_dati_valid (port_fab_dati_valid),
      .port_fab_dati       (port_fab_dati),
      .fab_port_dati_ready (fab_port_dati_ready),
      .fab_port_snp_valid  (fab_port_snp_valid),
      .fab_port_snp        (fab_port_snp),
      .port_fab_snp_ready  (port_fab_snp_ready),
      .fab_port_rspo_valid (fab_port_rspo_valid),
      .fab_port_rspo       (fab_port_rspo),
      .port_fab_rspo_ready (port_fab_rspo_ready),
      .fab_port_dato_valid (fab_port_dato_valid),
      .fab_port_dato       (fab_port_dato),
      .port_fab_dato_ready (port_fab_dato_ready),
      .port_cfg_event      (port_cfg_event),
      .port_cfg_event_count(port_cfg_event_count)
  );

  // ---------------------------------------------------------------------------
  // Model state
  // ---------------------------------------------------------------------------

  typedef enum int {
    TXN_FREE,
    TXN_OUT,
    TXN_RETRIED,
    TXN_LOCAL
  } txn_state_e;

  typedef enum int {
    HOME_FREE,
    HOME_READ,
    HOME_UPGRADE,
    HOME_EVICT_DATA,
    HOME_WRITE,
    HOME_ATOMIC,
    HOME_SNOOP
  } home_kind_e;

  typedef struct {
    lhn_req_t req;
    logic     legal;
  } req_item_t;

  typedef struct {
    home_kind_e              kind;
    int                      beats;
    logic                    ack;
    logic                    resp;
    logic [TXN_ID_WIDTH-1:0] txn_id;
  } home_entry_t;

  typedef struct {
    logic [7:0]          cause;
    logic [PA_WIDTH-1:0] addr;
    lhn_opcode_e         opcode;
  } event_item_t;

  int            seed;
  int            transactions;
  logic          reset_mid;
  int            errors;
  int            generated;
  int            completed;
  int unsigned   progress_cycle;

  // Requester
  txn_state_e    txn_state       [NUM_TXN_IDS];
  lhn_req_t      txn_req         [NUM_TXN_IDS];
  int            txn_local       [NUM_TXN_IDS];
  logic          txn_sent        [NUM_TXN_IDS];
  int            txn_queued      [NUM_TXN_IDS];
  int            req_credits;
  int            rspi_credits;
  int            dati_credits;
  req_item_t     req_queue       [          $];
  lhn_rspi_t     rspi_queue      [          $];
  logic          rspi_legal      [          $];
  lhn_dat_t      dati_queue      [          $];
  logic          dati_legal      [          $];
  int            retried         [ NUM_SLICES] [          2] [$];

  // Slice model
  home_entry_t   home            [ NUM_SLICES] [LiveEntries];
  int            grants_owed     [ NUM_SLICES] [          2];
  lhn_rspo_t     rspo_queue      [          $];
  lhn_dat_t      dato_queue      [          $];
  lhn_snp_t      snp_queue       [          $];

  // Scoreboard
  lhn_req_msg_t  expect_req      [ NUM_SLICES] [          $];
  lhn_rspi_msg_t expect_rspi     [          $];
  lhn_dati_msg_t expect_dati     [          $];
  lhn_rspo_t     expect_rspo     [          $];
  lhn_dat_t      expect_dato     [          $];
  lhn_snp_t      expect_snp      [          $];
  event_item_t   expect_event    [          $];
  int            events_counted;
  int            events_expected;
  int            events_captured;
  int            init_pulses     [          3];
  int unsigned   init_first      [          3];
  int unsigned   init_last       [          3];

  function automatic int urand(input int limit);
    return $urandom_range(limit - 1, 0);
  endfunction

  function automatic logic chance(input int percent);
    return urand(100) < percent;
  endfunction

  function automatic int class_of(input lhn_opcode_e opcode);
    return ((opcode == OP_WB_DIRTY) || (opcode == OP_WB_CLEAN) || (opcode == OP_EVICT)) ? 1 : 0;
  endfunction

  function automatic logic [PA_WIDTH-1:0] random_addr();
    return PA_WIDTH'({$urandom(), $urandom()});
  endfunction

  task automatic fail(input string message);
    errors++;
    $error("%s", message);
  endtask

  task automatic model_reset();
    for (int id = 0; id < NUM_TXN_IDS; id++) begin
      txn_state[id]  = TXN_FREE;
      txn_local[id]  = 0;
      txn_sent[id]   = 1'b0;
      txn_queued[id] = 0;
    end
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      for (int entry = 0; entry < LiveEntries; entry++) begin
        home[slice][entry].kind = HOME_FREE;
      end
      for (int cls = 0; cls < 2; cls++) begin
        retried[slice][cls].delete();
        grants_owed[slice][cls] = 0;
      end
      expect_req[slice].delete();
    end
    req_credits  = 0;
    rspi_credits = 0;
    dati_credits = 0;
    req_queue.delete();
    rspi_queue.delete();
    rspi_legal.delete();
    dati_queue.delete();
    dati_legal.delete();
    rspo_queue.delete();
    dato_queue.delete();
    snp_queue.delete();
    expect_rspi.delete();
    expect_dati.delete();
    expect_rspo.delete();
    expect_dato.delete();
    expect_snp.delete();
    expect_event.delete();
    events_counted  = 0;
    events_expected = 0;
    events_captured = 0;
    for (int link = 0; link < 3; link++) begin
      init_pulses[link] = 0;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Requester actions
  // ---------------------------------------------------------------------------

  task automatic expect_error_event(input logic [7:0] cause, input logic [PA_WIDTH-1:0] addr,
                                    input lhn_opcode_e opcode);
    event_item_t item;
    item.cause  = cause;
    item.addr   = addr;
    item.opcode = opcode;
    expect_event.push_back(item);
    events_expected++;
  endtask

  function automatic int pick_txn(input txn_state_e state, input logic even_only);
    int candidates[$];
    for (int id = 0; id < NUM_TXN_IDS; id++) begin
      if ((txn_state[id] == state) && (!even_only || (id % 2 == 0))) begin
        candidates.push_back(id);
      end
    end
    if (candidates.size() == 0) begin
      return -1;
    end
    return candidates[urand(candidates.size())];
  endfunction

  // Outstanding at the port and not waiting to be resent
  function automatic int pick_sent_txn();
    int candidates[$];
    for (int id = 0; id < NUM_TXN_IDS; id += 2) begin
      if ((txn_state[id] == TXN_OUT) && txn_sent[id] && (txn_queued[id] == 0)) begin
        candidates.push_back(id);
      end
    end
    if (candidates.size() == 0) begin
      return -1;
    end
    return candidates[urand(candidates.size())];
  endfunction

  task automatic new_legal_request();
    int id;
    lhn_req_t req;
    lhn_opcode_e opcodes[9] = '{
        OP_RD_SHARED,
        OP_RD_UNIQUE,
        OP_UPGRADE,
        OP_WB_DIRTY,
        OP_WB_CLEAN,
        OP_EVICT,
        OP_WR_UNIQUE_PTL,
        OP_WR_UNIQUE_FULL,
        OP_ATOMIC
    };
    id = pick_txn(TXN_FREE, 1'b0);
    if (id < 0) begin
      return;
    end
    req             = '0;
    req.addr        = random_addr();
    req.opcode      = opcodes[urand(9)];
    req.txn_id      = TXN_ID_WIDTH'(id);
    req.atomic_op   = lhn_atomic_op_e'(urand(10));
    req.atomic_size = lhn_atomic_size_e'(urand(2));
    if (req.opcode == OP_ATOMIC) begin
      req.addr[2:0] = '0;
    end
    txn_state[id] = TXN_OUT;
    txn_req[id]   = req;
    txn_sent[id]  = 1'b0;
    txn_queued[id]++;
    req_queue.push_back('{req: req, legal: 1'b1});
    generated++;
  endtask

  // Built in the cycle it is sent, so that the port and the model see the same state
  task automatic make_illegal_request(output logic made, output lhn_req_t req);
    int         kind;
    int         id;
    logic [7:0] cause;
    made       = 1'b0;
    req        = '0;
    req.addr   = random_addr();
    req.opcode = OP_RD_SHARED;
    id         = -1;
    kind       = urand(6);
    case (kind)
      0: begin
        cause      = CauseBadOpcode;
        req.opcode = lhn_opcode_e'(4'hA + 4'(urand(6)));
      end
      1: begin
        cause      = CauseReadOncePort;
        req.opcode = OP_READ_ONCE;
      end
      2: begin
        cause         = CauseBadAtomicOp;
        req.opcode    = OP_ATOMIC;
        req.atomic_op = lhn_atomic_op_e'(4'hA + 4'(urand(6)));
        req.addr[2:0] = '0;
      end
      3: begin
        cause           = CauseAtomicAlign;
        req.opcode      = OP_ATOMIC;
        req.atomic_size = lhn_atomic_size_e'(urand(2));
        if (req.atomic_size == ATOMIC_SIZE_64) begin
          req.addr[2:0] = 3'(1 + urand(7));
        end else begin
          req.addr[1:0] = 2'(1 + urand(3));
        end
      end
      4: begin
        cause = CauseTxnIdReuse;
        id    = pick_sent_txn();
        if (id < 0) begin
          made = 1'b0;
          return;
        end
        req.opcode = OP_RD_UNIQUE;
      end
      default: begin
        cause      = CauseResendNoRetry;
        req.resend = 1'b1;
        if (chance(50)) begin
          id = pick_sent_txn();
          if (id < 0) begin
            made = 1'b0;
            return;
          end
        end
      end
    endcase
    if (id < 0) begin
      id = pick_txn(TXN_FREE, 1'b0);
      if (id < 0) begin
        made = 1'b0;
        return;
      end
      txn_state[id] = TXN_LOCAL;
    end
    req.txn_id = TXN_ID_WIDTH'(id);
    txn_local[id]++;
    expect_error_event(cause, req.addr, req.opcode);
    made = 1'b1;
  endtask

  task automatic send_rspi(input lhn_rspi_t rsp, input logic legal);
    rspi_queue.push_back(rsp);
    rspi_legal.push_back(legal);
  endtask

  task automatic send_dati(input lhn_dat_t dat, input logic legal);
    dati_queue.push_back(dat);
    dati_legal.push_back(legal);
  endtask

  function automatic lhn_dat_t make_beat(input lhn_dat_opcode_e opcode,
                                         input logic [HTID_WIDTH-1:0] htid, input logic beat);
    lhn_dat_t dat;
    dat          = '0;
    dat.opcode   = opcode;
    dat.htid     = htid;
    dat.beat     = beat;
    dat.be       = '1;
    dat.data     = {8{$urandom()}};
    dat.tgt_port = PORT_ID_WIDTH'(urand(NUM_REQ_PORTS));
    return dat;
  endfunction

  // Messages that no transaction expects, to be dropped
  task automatic new_stray_message();
    lhn_rspi_t                  rsp;
    logic      [HTID_WIDTH-1:0] htid;
    htid = {SLICE_ID_WIDTH'(urand(NUM_SLICES)), 1'b1, 5'(urand(32))};
    rsp = '0;
    rsp.htid = htid;
    if (chance(50)) begin
      rsp.opcode = RSPI_COMP_ACK;
      send_rspi(rsp, 1'b0);
      expect_error_event(CauseAckUnexpected, '0, OP_RD_SHARED);
    end else begin
      send_dati(make_beat(DAT_WRITE, htid, 1'(urand(2))), 1'b0);
      expect_error_event(CauseDatUnexpected, '0, OP_RD_SHARED);
    end
  endtask

  // Requester reaction to what the home sends
  task automatic requester_take_rsp(input lhn_rspo_t rsp);
    int          id;
    lhn_rspi_t   ack;
    lhn_opcode_e opcode;
    id         = int'(rsp.txn_id);
    opcode     = txn_req[id].opcode;
    ack        = '0;
    ack.opcode = RSPI_COMP_ACK;
    ack.htid   = rsp.htid;
    case (rsp.opcode)
      RSPO_RETRY: begin
        txn_state[id] = TXN_RETRIED;
        retried[rsp.slice][rsp.retry_class].push_back(id);
      end
      RSPO_CRD_GRANT: begin
        if (retried[rsp.slice][rsp.retry_class].size() == 0) begin
          fail($sformatf(
               "CRD_GRANT for slice %0d class %0d with nothing retried", rsp.slice, rsp.retry_class
               ));
        end else begin
          lhn_req_t req;
          id            = retried[rsp.slice][rsp.retry_class].pop_front();
          txn_state[id] = TXN_OUT;
          req           = txn_req[id];
          req.resend    = 1'b1;
          txn_queued[id]++;
          req_queue.push_back('{req: req, legal: 1'b1});
        end
      end
      RSPO_COMP, RSPO_COMP_FAIL: begin
        if ((opcode == OP_UPGRADE) || (rsp.opcode == RSPO_COMP_FAIL)) begin
          send_rspi(ack, 1'b1);
        end
        txn_state[id] = TXN_FREE;
        completed++;
      end
      RSPO_WR_GO: begin
        int beats;
        beats = (opcode == OP_ATOMIC) ? 1 : BEATS_PER_LINE;
        for (int beat = 0; beat < beats; beat++) begin
          send_dati(make_beat(DAT_WRITE, rsp.htid, 1'(beat)), 1'b1);
        end
        if ((opcode == OP_WB_DIRTY) || (opcode == OP_WB_CLEAN)) begin
          txn_state[id] = TXN_FREE;
          completed++;
        end
      end
      RSPO_ERROR: begin
        txn_state[id] = TXN_FREE;
        completed++;
      end
      default: begin
        fail($sformatf("unexpected RSP out opcode %0d", rsp.opcode));
      end
    endcase
  endtask

  task automatic requester_take_dat(input lhn_dat_t dat);
    int        id;
    lhn_rspi_t ack;
    id = int'(dat.txn_id);
    if (txn_req[id].opcode == OP_ATOMIC) begin
      txn_state[id] = TXN_FREE;
      completed++;
    end else if (dat.beat) begin
      ack        = '0;
      ack.opcode = RSPI_COMP_ACK;
      ack.htid   = dat.htid;
      send_rspi(ack, 1'b1);
      txn_state[id] = TXN_FREE;
      completed++;
    end
  endtask

  task automatic requester_take_snp(input lhn_snp_t snp);
    lhn_rspi_t rsp;
    logic      data;
    logic      fwd;
    rsp = '0;
    rsp.opcode = RSPI_SNP_RESP;
    rsp.htid = snp.htid;
    rsp.new_state = CS_I;
    fwd = ((snp.opcode == SNP_FWD_SHARED) || (snp.opcode == SNP_FWD_UNIQUE)) && chance(70);
    data = (snp.opcode != SNP_INV) && !fwd && chance(50);
    rsp.forwarded = fwd;
    rsp.data_to_home = data;
    send_rspi(rsp, 1'b1);
    if (fwd && chance(20)) begin
      lhn_dat_t stray;
      stray          = make_beat(DAT_FWD, snp.htid, 1'b0);
      stray.tgt_port = PORT_ID_WIDTH'(NUM_REQ_PORTS + urand(4));
      send_dati(stray, 1'b0);
      expect_error_event(CauseDatUnexpected, '0, OP_RD_SHARED);
    end
    if (fwd || data) begin
      for (int beat = 0; beat < BEATS_PER_LINE; beat++) begin
        send_dati(make_beat(fwd ? DAT_FWD : DAT_SNOOP, snp.htid, 1'(beat)), 1'b1);
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Slice model actions
  // ---------------------------------------------------------------------------

  function automatic int free_entry(input int slice);
    int candidates[$];
    for (int entry = 0; entry < LiveEntries; entry++) begin
      if (home[slice][entry].kind == HOME_FREE) begin
        candidates.push_back(entry);
      end
    end
    if (candidates.size() == 0) begin
      return -1;
    end
    return candidates[urand(candidates.size())];
  endfunction

  function automatic lhn_rspo_t make_rsp(input lhn_rspo_opcode_e opcode,
                                         input logic [TXN_ID_WIDTH-1:0] txn_id,
                                         input logic [HTID_WIDTH-1:0] htid);
    lhn_rspo_t rsp;
    rsp        = '0;
    rsp.opcode = opcode;
    rsp.txn_id = txn_id;
    rsp.htid   = htid;
    rsp.state  = CS_E;
    return rsp;
  endfunction

  task automatic home_take_req(input int slice, input lhn_req_msg_t msg);
    int                         entry;
    logic      [HTID_WIDTH-1:0] htid;
    lhn_req_t                   req;
    lhn_rspo_t                  rsp;
    req = msg.req;
    if (!req.resend && chance(10)) begin
      rsp             = make_rsp(RSPO_RETRY, req.txn_id, '0);
      rsp.slice       = SLICE_ID_WIDTH'(slice);
      rsp.retry_class = lhn_retry_class_e'(class_of(req.opcode));
      rspo_queue.push_back(rsp);
      grants_owed[slice][class_of(req.opcode)]++;
      return;
    end
    entry = free_entry(slice);
    if (entry < 0) begin
      fail("slice model ran out of entries");
      return;
    end
    htid = {SLICE_ID_WIDTH'(slice), 1'b0, 5'(entry)};
    home[slice][entry].txn_id = req.txn_id;
    home[slice][entry].ack    = 1'b0;
    home[slice][entry].beats  = 0;
    case (req.opcode)
      OP_RD_SHARED, OP_RD_UNIQUE: begin
        if (req.txn_id[0] && chance(10)) begin
          rspo_queue.push_back(make_rsp(RSPO_ERROR, req.txn_id, htid));
          return;
        end
        home[slice][entry].kind = HOME_READ;
        home[slice][entry].ack  = 1'b1;
        for (int beat = 0; beat < BEATS_PER_LINE; beat++) begin
          lhn_dat_t dat;
          dat          = make_beat(chance(30) ? DAT_FWD : DAT_READ, htid, 1'(beat));
          dat.txn_id   = req.txn_id;
          dat.tgt_port = PORT_ID_WIDTH'(PortId);
          dato_queue.push_back(dat);
        end
      end
      OP_UPGRADE: begin
        home[slice][entry].kind = HOME_UPGRADE;
        home[slice][entry].ack  = 1'b1;
        rspo_queue.push_back(make_rsp(chance(30) ? RSPO_COMP_FAIL : RSPO_COMP, req.txn_id, htid));
      end
      OP_WB_DIRTY, OP_WB_CLEAN: begin
        if (chance(30)) begin
          rspo_queue.push_back(make_rsp(RSPO_COMP, req.txn_id, htid));
          return;
        end
        home[slice][entry].kind  = HOME_EVICT_DATA;
        home[slice][entry].beats = BEATS_PER_LINE;
        rspo_queue.push_back(make_rsp(RSPO_WR_GO, req.txn_id, htid));
      end
      OP_WR_UNIQUE_PTL, OP_WR_UNIQUE_FULL: begin
        home[slice][entry].kind  = HOME_WRITE;
        home[slice][entry].beats = BEATS_PER_LINE;
        rspo_queue.push_back(make_rsp(RSPO_WR_GO, req.txn_id, htid));
      end
      OP_ATOMIC: begin
        home[slice][entry].kind  = HOME_ATOMIC;
        home[slice][entry].beats = 1;
        rspo_queue.push_back(make_rsp(RSPO_WR_GO, req.txn_id, htid));
      end
      default: begin
        rspo_queue.push_back(make_rsp(RSPO_COMP, req.txn_id, htid));
      end
    endcase
  endtask

  task automatic home_new_snoop();
    int                      slice;
    int                      entry;
    lhn_snp_t                snp;
    logic     [PA_WIDTH-1:0] addr;
    slice = urand(NUM_SLICES);
    entry = free_entry(slice);
    if (entry < 0) begin
      return;
    end
    snp                      = '0;
    snp.opcode               = lhn_snp_opcode_e'(urand(6));
    snp.htid                 = {SLICE_ID_WIDTH'(slice), 1'b0, 5'(entry)};
    addr                     = random_addr();
    snp.line_addr            = addr[PA_WIDTH-1:LINE_OFFSET_WIDTH];
    home[slice][entry].kind  = HOME_SNOOP;
    home[slice][entry].resp  = 1'b1;
    home[slice][entry].beats = 0;
    snp_queue.push_back(snp);
  endtask

  task automatic home_take_rspi(input lhn_rspi_t rsp);
    int slice;
    int entry;
    slice = int'(rsp.htid[HTID_WIDTH-1-:SLICE_ID_WIDTH]);
    entry = int'(rsp.htid[4:0]);
    if (rsp.opcode == RSPI_COMP_ACK) begin
      if (!home[slice][entry].ack) begin
        fail($sformatf("COMP_ACK for HTID %0h reached the slice unexpected", rsp.htid));
      end
      home[slice][entry].kind = HOME_FREE;
    end else begin
      home[slice][entry].resp = 1'b0;
      home[slice][entry].beats += (rsp.data_to_home || rsp.forwarded) ? BEATS_PER_LINE : 0;
      if (home[slice][entry].beats == 0) begin
        home[slice][entry].kind = HOME_FREE;
      end
    end
  endtask

  task automatic home_take_dati(input lhn_dat_t dat);
    int slice;
    int entry;
    slice = int'(dat.htid[HTID_WIDTH-1-:SLICE_ID_WIDTH]);
    entry = int'(dat.htid[4:0]);
    home[slice][entry].beats--;
    case (home[slice][entry].kind)
      HOME_SNOOP: begin
        if (!home[slice][entry].resp && (home[slice][entry].beats == 0)) begin
          home[slice][entry].kind = HOME_FREE;
        end
      end
      HOME_EVICT_DATA: begin
        if (home[slice][entry].beats == 0) begin
          home[slice][entry].kind = HOME_FREE;
        end
      end
      HOME_WRITE: begin
        if (home[slice][entry].beats == 0) begin
          rspo_queue.push_back(make_rsp(RSPO_COMP, home[slice][entry].txn_id, dat.htid));
          home[slice][entry].kind = HOME_FREE;
        end
      end
      HOME_ATOMIC: begin
        lhn_dat_t old_value;
        old_value          = make_beat(DAT_READ, dat.htid, 1'b0);
        old_value.txn_id   = home[slice][entry].txn_id;
        old_value.tgt_port = PORT_ID_WIDTH'(PortId);
        dato_queue.push_back(old_value);
        home[slice][entry].kind = HOME_FREE;
      end
      default: begin
        fail($sformatf("DAT in for HTID %0h reached the slice unexpected", dat.htid));
      end
    endcase
  endtask

  // ---------------------------------------------------------------------------
  // Monitor, at the rising edge
  // ---------------------------------------------------------------------------

  initial
    forever begin
      @(posedge clk);
      if (rst_n) begin
        // Credits
        if (hn_rn_req_credit) begin
          req_credits++;
        end
        if (hn_rn_rsp_credit) begin
          rspi_credits++;
        end
        if (hn_rn_dat_credit) begin
          dati_credits++;
        end
        for (int link = 0; link < 3; link++) begin
          logic pulse;
          pulse = (link == 0) ? hn_rn_req_credit : (link == 1) ? hn_rn_rsp_credit : hn_rn_dat_credit;
          if (pulse && (init_pulses[link] < 4)) begin
            if (init_pulses[link] == 0) begin
              init_first[link] = cycle;
            end
            init_last[link] = cycle;
            init_pulses[link]++;
            if ((init_pulses[link] == 4) && (init_last[link] - init_first[link] != 3)) begin
              fail($sformatf("initial credits of link %0d not on consecutive cycles", link));
            end
          end
          if (pulse && !init_done) begin
            fail($sformatf("credit on link %0d before initialization", link));
          end
        end
        if ((req_credits > REQ_CREDITS) || (rspi_credits > RSPI_CREDITS)
          || (dati_credits > DATI_CREDITS)) begin
          fail($sformatf(
               "requester holds %0d/%0d/%0d credits", req_credits, rspi_credits, dati_credits));
        end

        // Requests at the slices
        for (int slice = 0; slice < NUM_SLICES; slice++) begin
          if (port_fab_req_valid[slice] && fab_port_req_ready[slice]) begin
            progress_cycle = cycle;
            if (expect_req[slice].size() == 0) begin
              fail($sformatf("unexpected request at slice %0d", slice));
            end else begin
              lhn_req_msg_t expected;
              expected = expect_req[slice].pop_front();
              if (port_fab_req[slice] != expected) begin
                fail($sformatf("slice %0d got %p, expected %p", slice, port_fab_req[slice], expected
                     ));
              end else begin
                home_take_req(slice, port_fab_req[slice]);
              end
            end
          end
        end

        if (port_fab_rspi_valid && fab_port_rspi_ready) begin
          progress_cycle = cycle;
          if ((expect_rspi.size() == 0) || (port_fab_rspi != expect_rspi[0])) begin
            fail($sformatf("RSP in %p at the fabric was not expected", port_fab_rspi));
          end else begin
            void'(expect_rspi.pop_front());
            home_take_rspi(port_fab_rspi.rsp);
          end
        end

        if (port_fab_dati_valid && fab_port_dati_ready) begin
          progress_cycle = cycle;
          if ((expect_dati.size() == 0) || (port_fab_dati != expect_dati[0])) begin
            fail($sformatf("DAT in %p at the fabric was not expected", port_fab_dati));
          end else begin
            void'(expect_dati.pop_front());
            home_take_dati(port_fab_dati.dat);
          end
        end

        // Outbound to the fabric side
        if (fab_port_rspo_valid && port_fab_rspo_ready) begin
          expect_rspo.push_back(rspo_queue.pop_front());
        end
        if (fab_port_dato_valid && port_fab_dato_ready) begin
          expect_dato.push_back(dato_queue.pop_front());
        end
        if (fab_port_snp_valid && port_fab_snp_ready) begin
          expect_snp.push_back(snp_queue.pop_front());
        end

        // Messages at the requester
        if (hn_rn_rsp_valid && rn_hn_rsp_ready) begin
          int id;
          progress_cycle = cycle;
          id = int'(hn_rn_rsp.txn_id);
          if ((hn_rn_rsp.opcode == RSPO_ERROR) && (txn_local[id] > 0)) begin
            txn_local[id]--;
            if (txn_state[id] == TXN_LOCAL && txn_local[id] == 0) begin
              txn_state[id] = TXN_FREE;
            end
          end else if ((expect_rspo.size() == 0) || (hn_rn_rsp != expect_rspo[0])) begin
            fail($sformatf("RSP out %p at the requester was not expected", hn_rn_rsp));
          end else begin
            void'(expect_rspo.pop_front());
            requester_take_rsp(hn_rn_rsp);
          end
        end
        if (hn_rn_dat_valid && rn_hn_dat_ready) begin
          progress_cycle = cycle;
          if ((expect_dato.size() == 0) || (hn_rn_dat != expect_dato[0])) begin
            fail($sformatf("DAT out %p at the requester was not expected", hn_rn_dat));
          end else begin
            void'(expect_dato.pop_front());
            requester_take_dat(hn_rn_dat);
          end
        end
        if (hn_rn_snp_valid && rn_hn_snp_ready) begin
          progress_cycle = cycle;
          if ((expect_snp.size() == 0) || (hn_rn_snp != expect_snp[0])) begin
            fail($sformatf("SNP %p at the requester was not expected", hn_rn_snp));
          end else begin
            void'(expect_snp.pop_front());
            requester_take_snp(hn_rn_snp);
          end
        end

        // Protocol events
        if (port_cfg_event_count != 0) begin
          int match;
          events_counted += int'(port_cfg_event_count);
          match = -1;
          if (!port_cfg_event.valid || (port_cfg_event.err_class != ERR_PROTOCOL)
            || (port_cfg_event.port != PORT_ID_WIDTH'(PortId))) begin
            fail($sformatf("malformed event %p", port_cfg_event));
          end
          foreach (expect_event[index]) begin
            if ((match < 0) && (expect_event[index].cause == port_cfg_event.syndrome)
              && (expect_event[index].addr == port_cfg_event.addr)
              && (expect_event[index].opcode == port_cfg_event.opcode)) begin
              match = index;
            end
          end
          if (match < 0) begin
            fail($sformatf("event %p was not expected", port_cfg_event));
          end else begin
            expect_event.delete(match);
            events_captured++;
          end
        end
      end
    end

  // ---------------------------------------------------------------------------
  // Drivers, at the falling edge
  // ---------------------------------------------------------------------------

  logic generating;
  logic stop_snoops;
  logic rspo_hold;
  logic dato_hold;
  logic snp_hold;

  always @(posedge clk) begin
    rspo_hold <= fab_port_rspo_valid && !port_fab_rspo_ready;
    dato_hold <= fab_port_dato_valid && !port_fab_dato_ready;
    snp_hold  <= fab_port_snp_valid && !port_fab_snp_ready;
  end

  initial
    forever begin
      @(negedge clk);
      rn_hn_req_valid     <= 1'b0;
      rn_hn_rsp_valid     <= 1'b0;
      rn_hn_dat_valid     <= 1'b0;
      fab_port_rspo_valid <= 1'b0;
      fab_port_dato_valid <= 1'b0;
      fab_port_snp_valid  <= 1'b0;
      rn_hn_snp_ready     <= chance(80);
      rn_hn_rsp_ready     <= chance(80);
      rn_hn_dat_ready     <= chance(80);
      fab_port_rspi_ready <= chance(70);
      fab_port_dati_ready <= chance(70);
      for (int slice = 0; slice < NUM_SLICES; slice++) begin
        fab_port_req_ready[slice] <= chance(60);
      end

      if (rst_n && init_done) begin
        // New work
        if (generating && (req_queue.size() < 3) && chance(70)) begin
          new_legal_request();
        end
        if (generating && chance(2)) begin
          new_stray_message();
        end
        if (!stop_snoops && chance(5)) begin
          home_new_snoop();
        end
        for (int slice = 0; slice < NUM_SLICES; slice++) begin
          for (int cls = 0; cls < 2; cls++) begin
            if ((grants_owed[slice][cls] > 0) && chance(10)) begin
              lhn_rspo_t grant;
              grant             = make_rsp(RSPO_CRD_GRANT, TXN_ID_WIDTH'(urand(64)), '0);
              grant.slice       = SLICE_ID_WIDTH'(slice);
              grant.retry_class = lhn_retry_class_e'(cls);
              rspo_queue.push_back(grant);
              grants_owed[slice][cls]--;
            end
          end
        end

        // Requester links
        if ((req_credits > 0) && chance(70)) begin
          lhn_req_t illegal;
          logic     made;
          made = 1'b0;
          if (generating && chance(10)) begin
            make_illegal_request(made, illegal);
          end
          if (made) begin
            req_credits--;
            rn_hn_req_valid <= 1'b1;
            rn_hn_req       <= illegal;
          end else if (req_queue.size() > 0) begin
            req_item_t    item;
            lhn_req_msg_t msg;
            item = req_queue.pop_front();
            req_credits--;
            rn_hn_req_valid <= 1'b1;
            rn_hn_req       <= item.req;
            txn_sent[item.req.txn_id] = 1'b1;
            txn_queued[item.req.txn_id]--;
            msg.req      = item.req;
            msg.src_port = PORT_ID_WIDTH'(PortId);
            msg.stamp    = stamp;
            expect_req[slice_of(item.req.addr)].push_back(msg);
          end
        end
        if ((rspi_credits > 0) && (rspi_queue.size() > 0) && chance(70)) begin
          lhn_rspi_t rsp;
          logic      legal;
          rsp   = rspi_queue.pop_front();
          legal = rspi_legal.pop_front();
          rspi_credits--;
          rn_hn_rsp_valid <= 1'b1;
          rn_hn_rsp       <= rsp;
          if (legal) begin
            expect_rspi.push_back('{rsp: rsp, src_port: PORT_ID_WIDTH'(PortId)});
          end
        end
        if ((dati_credits > 0) && (dati_queue.size() > 0) && chance(70)) begin
          lhn_dat_t dat;
          logic     legal;
          dat   = dati_queue.pop_front();
          legal = dati_legal.pop_front();
          dati_credits--;
          rn_hn_dat_valid <= 1'b1;
          rn_hn_dat       <= dat;
          if (legal) begin
            expect_dati.push_back('{dat: dat, src_port: PORT_ID_WIDTH'(PortId)});
          end
        end

        // Slice model links hold valid until taken
        if ((rspo_queue.size() > 0) && (rspo_hold || chance(60))) begin
          fab_port_rspo_valid <= 1'b1;
          fab_port_rspo       <= rspo_queue[0];
        end
        if ((dato_queue.size() > 0) && (dato_hold || chance(70))) begin
          fab_port_dato_valid <= 1'b1;
          fab_port_dato       <= dato_queue[0];
        end
        if ((snp_queue.size() > 0) && (snp_hold || chance(60))) begin
          fab_port_snp_valid <= 1'b1;
          fab_port_snp       <= snp_queue[0];
        end
      end
    end

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  function automatic logic idle();
    logic busy;
    busy = (req_queue.size() != 0) || (rspi_queue.size() != 0) || (dati_queue.size() != 0)
         || (rspo_queue.size() != 0) || (dato_queue.size() != 0) || (snp_queue.size() != 0)
         || (expect_rspi.size() != 0) || (expect_dati.size() != 0) || (expect_rspo.size() != 0)
         || (expect_dato.size() != 0) || (expect_snp.size() != 0);
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      busy = busy || (expect_req[slice].size() != 0);
      for (int cls = 0; cls < 2; cls++) begin
        busy = busy || (grants_owed[slice][cls] != 0) || (retried[slice][cls].size() != 0);
      end
      for (int entry = 0; entry < LiveEntries; entry++) begin
        busy = busy || (home[slice][entry].kind != HOME_FREE);
      end
    end
    for (int id = 0; id < NUM_TXN_IDS; id++) begin
      busy = busy || (txn_state[id] != TXN_FREE);
    end
    return !busy;
  endfunction

  task automatic run_phase(input int count);
    int target;
    target      = generated + count;
    generating  = 1'b1;
    stop_snoops = 1'b0;
    while (generated < target) begin
      @(posedge clk);
    end
    generating  = 1'b0;
    stop_snoops = 1'b1;
    repeat (4) @(posedge clk);
    while (!idle()) begin
      @(posedge clk);
    end
    repeat (20) @(posedge clk);
  endtask

  task automatic start_after_reset();
    int delay;
    init_done = 1'b0;
    delay     = 5 + urand(40);
    repeat (delay) @(posedge clk);
    @(negedge clk);
    init_done = 1'b1;
    repeat (8) @(posedge clk);
    for (int link = 0; link < 3; link++) begin
      if (init_pulses[link] != 4) begin
        fail($sformatf("link %0d returned %0d initial credits", link, init_pulses[link]));
      end
    end
  endtask

  task automatic check_drained();
    if ((req_credits != REQ_CREDITS) || (rspi_credits != RSPI_CREDITS)
        || (dati_credits != DATI_CREDITS)) begin
      fail($sformatf("credits %0d/%0d/%0d after draining", req_credits, rspi_credits, dati_credits
           ));
    end
    if ((events_counted != events_expected)
        || (expect_event.size() != events_expected - events_captured)) begin
      fail($sformatf("%0d protocol events counted, %0d expected", events_counted, events_expected));
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    if (!$value$plusargs("transactions=%d", transactions)) begin
      transactions = 3000;
    end
    if (!$value$plusargs("reset_mid=%d", reset_mid)) begin
      reset_mid = 1'b0;
    end
    void'($urandom(seed));
    errors         = 0;
    generated      = 0;
    completed      = 0;
    cycle          = 0;
    generating     = 1'b0;
    stop_snoops    = 1'b1;
    init_done      = 1'b0;
    progress_cycle = 0;
    model_reset();
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    start_after_reset();

    if (reset_mid) begin
      // Reset in mid-traffic, then start again from a clean model
      generating  = 1'b1;
      stop_snoops = 1'b0;
      repeat (300 + urand(300)) @(posedge clk);
      @(negedge clk);
      rst_n       = 1'b0;
      init_done   = 1'b0;
      generating  = 1'b0;
      stop_snoops = 1'b1;
      repeat (3) @(negedge clk);
      model_reset();
      repeat (2) @(negedge clk);
      rst_n = 1'b1;
      start_after_reset();
    end

    run_phase(transactions);
    check_drained();
    $display("%0d requests generated, %0d completed, %0d protocol events", generated, completed,
             events_counted);
    if (errors != 0) begin
      $fatal(1, "%0d checks failed", errors);
    end
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    forever begin
      @(posedge clk);
      if ((cycle - progress_cycle > WatchdogCycles) && rst_n && init_done) begin
        $fatal(1, "watchdog: no progress for %0d cycles", WatchdogCycles);
      end
      if (cycle > CycleLimit) begin
        $fatal(1, "watchdog: test did not finish in %0d cycles", CycleLimit);
      end
    end
  end

endmodule
