// -----------------------------------------------------------------------------
// tb_fabric.sv
// Fabric test through the requester ports
// -----------------------------------------------------------------------------

// Model tasks take whole messages and read only the fields they need
/* verilator lint_off UNUSEDSIGNAL */

module tb_fabric;
  import lhn_pkg::*;

  localparam int WatchdogCycles = 3000;
  localparam int CycleLimit = 200000;
  localparam int SliceEntries = 64;
  localparam int RequestIds = 32;
  localparam int OrderDepth = 3;

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT
  // ---------------------------------------------------------------------------

  logic                                              clk;
  logic                                              rst_n;
  logic                                              init_done;
  int unsigned                                       cycle;
  logic          [  STAMP_WIDTH-1:0]                 fab_port_stamp;

  logic          [NUM_REQ_PORTS-1:0]                 rn_hn_req_valid;
  lhn_req_t      [NUM_REQ_PORTS-1:0]                 rn_hn_req;
  logic          [NUM_REQ_PORTS-1:0]                 hn_rn_req_credit;
  logic          [NUM_REQ_PORTS-1:0]                 rn_hn_rsp_valid;
  lhn_rspi_t     [NUM_REQ_PORTS-1:0]                 rn_hn_rsp;
  logic          [NUM_REQ_PORTS-1:0]                 hn_rn_rsp_credit;
  logic          [NUM_REQ_PORTS-1:0]                 rn_hn_dat_valid;
  lhn_dat_t      [NUM_REQ_PORTS-1:0]                 rn_hn_dat;
  logic          [NUM_REQ_PORTS-1:0]                 hn_rn_dat_credit;
  logic          [NUM_REQ_PORTS-1:0]                 hn_rn_snp_valid;
  lhn_snp_t      [NUM_REQ_PORTS-1:0]                 hn_rn_snp;
  logic          [NUM_REQ_PORTS-1:0]                 rn_hn_snp_ready;
  logic          [NUM_REQ_PORTS-1:0]                 hn_rn_rsp_valid;
  lhn_rspo_t     [NUM_REQ_PORTS-1:0]                 hn_rn_rsp;
  logic          [NUM_REQ_PORTS-1:0]                 rn_hn_rsp_ready;
  logic          [NUM_REQ_PORTS-1:0]                 hn_rn_dat_valid;
  lhn_dat_t      [NUM_REQ_PORTS-1:0]                 hn_rn_dat;
  logic          [NUM_REQ_PORTS-1:0]                 rn_hn_dat_ready;

  logic          [    NUM_PORTS-1:0][NUM_SLICES-1:0] port_fab_req_valid;
  lhn_req_msg_t  [    NUM_PORTS-1:0][NUM_SLICES-1:0] port_fab_req;
  logic          [    NUM_PORTS-1:0][NUM_SLICES-1:0] fab_port_req_ready;
  logic          [NUM_REQ_PORTS-1:0]                 port_fab_rspi_valid;
  lhn_rspi_msg_t [NUM_REQ_PORTS-1:0]                 port_fab_rspi;
  logic          [NUM_REQ_PORTS-1:0]                 fab_port_rspi_ready;
  logic          [    NUM_PORTS-1:0]                 port_fab_dati_valid;
  lhn_dati_msg_t [    NUM_PORTS-1:0]                 port_fab_dati;
  logic          [    NUM_PORTS-1:0]                 fab_port_dati_ready;
  logic          [NUM_REQ_PORTS-1:0]                 fab_port_snp_valid;
  lhn_snp_t      [NUM_REQ_PORTS-1:0]                 fab_port_snp;
  logic          [NUM_REQ_PORTS-1:0]                 port_fab_snp_ready;
  logic          [    NUM_PORTS-1:0]                 fab_port_rspo_valid;
  lhn_rspo_t     [    NUM_PORTS-1:0]                 fab_port_rspo;
  logic          [    NUM_PORTS-1:0]                 port_fab_rspo_ready;
  logic          [    NUM_PORTS-1:0]                 fab_port_dato_valid;
  lhn_dat_t      [    NUM_PORTS-1:0]                 fab_port_dato;
  logic          [    NUM_PORTS-1:0]                 port_fab_dato_ready;

  logic          [   NUM_SLICES-1:0]                 fab_slc_req_valid;
  lhn_req_msg_t  [   NUM_SLICES-1:0]                 fab_slc_req;
  logic          [   NUM_SLICES-1:0]                 slc_fab_req_ready;
  logic          [   NUM_SLICES-1:0]                 fab_slc_rsp_valid;
  lhn_rspi_msg_t [   NUM_SLICES-1:0]                 fab_slc_rsp;
  logic          [   NUM_SLICES-1:0]                 slc_fab_rsp_ready;
  logic          [   NUM_SLICES-1:0]                 fab_slc_dat_valid;
  lhn_dati_msg_t [   NUM_SLICES-1:0]                 fab_slc_dat;
  logic          [   NUM_SLICES-1:0]                 slc_fab_dat_ready;
  logic          [   NUM_SLICES-1:0]                 slc_fab_snp_valid;
  lhn_snp_msg_t  [   NUM_SLICES-1:0]                 slc_fab_snp;
  logic          [   NUM_SLICES-1:0]                 fab_slc_snp_ready;
  logic          [   NUM_SLICES-1:0]                 slc_fab_rsp_valid;
  lhn_rspo_msg_t [   NUM_SLICES-1:0]                 slc_fab_rsp;
  logic          [   NUM_SLICES-1:0]                 fab_slc_rsp_ready;
  logic          [   NUM_SLICES-1:0]                 slc_fab_dat_valid;
  lhn_dat_t      [   NUM_SLICES-1:0]                 slc_fab_dat;
  logic          [   NUM_SLICES-1:0]                 fab_slc_dat_ready;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  for (genvar port = 0; port < NUM_REQ_PORTS; port++) begin : g_port
    lhn_ras_event_t       event_record;
    logic           [1:0] event_count;

    lhn_req_port u_port (
        .clk                 (clk),
        .rst_n               (rst_n),
        .strap_port_id       (PORT_ID_WIDTH'(port)),
        .cfg_port_init_done  (init_done),
        .fab_port_stamp      (fab_port_stamp),
        .rn_hn_req_valid     (rn_hn_req_valid[port]),
        .rn_hn_req           (rn_hn_req[port]),
        .hn_rn_req_credit    (hn_rn_req_credit[port]),
        .rn_hn_rsp_valid     (rn_hn_rsp_valid[port]),
        .rn_hn_rsp           (rn_hn_rsp[port]),
        .hn_rn_rsp_credit    (hn_rn_rsp_credit[port]),
        .rn_hn_dat_valid     (rn_hn_dat_valid[port]),
        .rn_hn_dat           (rn_hn_dat[port]),
        .hn_rn_dat_credit    (hn_rn_dat_credit[port]),
        .hn_rn_snp_valid     (hn_rn_snp_valid[port]),
        .hn_rn_snp           (hn_rn_snp[port]),
        .rn_hn_snp_ready     (rn_hn_snp_ready[port]),
        .hn_rn_rsp_valid     (hn_rn_rsp_valid[port]),
        .hn_rn_rsp           (hn_rn_rsp[port]),
        .rn_hn_rsp_ready     (rn_hn_rsp_ready[port]),
        .hn_rn_dat_valid     (hn_rn_dat_valid[port]),
        .hn_rn_dat           (hn_rn_dat[port]),
        .rn_hn_dat_ready     (rn_hn_dat_ready[port]),
        .port_fab_req_valid  (port_fab_req_valid[port]),
        .port_fab_req        (port_fab_req[port]),
        .fab_port_req_ready  (fab_port_req_ready[port]),
        .port_fab_rspi_valid (port_fab_rspi_valid[port]),
        .port_fab_rspi       (port_fab_rspi[port]),
        .fab_port_rspi_ready (fab_port_rspi_ready[port]),
        .port_fab_dati_valid (port_fab_dati_valid[port]),
        .port_fab_dati       (port_fab_dati[port]),
        .fab_port_dati_ready (fab_port_dati_ready[port]),
        .fab_port_snp_valid  (fab_port_snp_valid[port]),
        .fab_port_snp        (fab_port_snp[port]),
        .port_fab_snp_ready  (port_fab_snp_ready[port]),
        .fab_port_rspo_valid (fab_port_rspo_valid[port]),
        .fab_port_rspo       (fab_port_rspo[port]),
        .port_fab_rspo_ready (port_fab_rspo_ready[port]),
        .fab_port_dato_valid (fab_port_dato_valid[port]),
        .fab_port_dato       (fab_port_dato[port]),
        .port_fab_dato_ready (port_fab_dato_ready[port]),
        .port_cfg_event      (event_record),
        .port_cfg_event_count(event_count)
    );

    // Every message of this test is legal
    always @(posedge clk) begin
      if (rst_n && (event_count != 0)) begin
        $error("port %0d reported protocol event %p", port, event_record);
      end
    end
  end

  lhn_fabric u_fabric (
      .clk                (clk),
      .rst_n              (rst_n),
      .fab_port_stamp     (fab_port_stamp),
      .port_fab_req_valid (port_fab_req_valid),
      .port_fab_req       (port_fab_req),
      .fab_port_req_ready (fab_port_req_ready),
      .fab_slc_req_valid  (fab_slc_req_valid),
      .fab_slc_req        (fab_slc_req),
      .slc_fab_req_ready  (slc_fab_req_ready),
      .port_fab_rspi_valid(port_fab_rspi_valid),
      .port_fab_rspi      (port_fab_rspi),
      .fab_port_rspi_ready(fab_port_rspi_ready),
      .fab_slc_rsp_valid  (fab_slc_rsp_valid),
      .fab_slc_rsp        (fab_slc_rsp),
      .slc_fab_rsp_ready  (slc_fab_rsp_ready),
      .port_fab_dati_valid(port_fab_dati_valid),
      .port_fab_dati      (port_fab_dati),
      .fab_port_dati_ready(fab_port_dati_ready),
      .fab_slc_dat_valid  (fab_slc_dat_valid),
      .fab_slc_dat        (fab_slc_dat),
      .slc_fab_dat_ready  (slc_fab_dat_ready),
      .slc_fab_snp_valid  (slc_fab_snp_valid),
      .slc_fab_snp        (slc_fab_snp),
      .fab_slc_snp_ready  (fab_slc_snp_ready),
      .fab_port_snp_valid (fab_port_snp_valid),
      .fab_port_snp       (fab_port_snp),
      .port_fab_snp_ready (port_fab_snp_ready),
      .slc_fab_rsp_valid  (slc_fab_rsp_valid),
      .slc_fab_rsp        (slc_fab_rsp),
      .fab_slc_rsp_ready  (fab_slc_rsp_ready),
      .fab_port_rspo_valid(fab_port_rspo_valid),
      .fab_port_rspo      (fab_port_rspo),
      .port_fab_rspo_ready(port_fab_rspo_ready),
      .slc_fab_dat_valid  (slc_fab_dat_valid),
      .slc_fab_dat        (slc_fab_dat),
      .fab_slc_dat_ready  (fab_slc_dat_ready),
      .fab_port_dato_valid(fab_port_dato_valid),
      .fab_port_dato      (fab_port_dato),
      .port_fab_dato_ready(port_fab_dato_ready)
  );

  // The I/O port position sends nothing here and takes what it is sent
  assign port_fab_req_valid[IO_PORT_ID]  = '0;
  assign port_fab_req[IO_PORT_ID]        = '0;
  assign port_fab_dati_valid[IO_PORT_ID] = 1'b0;
  assign port_fab_dati[IO_PORT_ID]       = '0;

  // ---------------------------------------------------------------------------
  // Model state
  // ---------------------------------------------------------------------------

  typedef enum int {
    ENTRY_FREE,
    ENTRY_READ,
    ENTRY_WRITEBACK,
    ENTRY_SNOOP
  } entry_kind_e;

  typedef struct {
    int unsigned  cycle;
    int           port;
    lhn_req_msg_t msg;
  } sent_req_t;

  typedef struct {
    lhn_req_t    req;
    int unsigned send_at;
  } queued_req_t;

  typedef struct {
    entry_kind_e              kind;
    int                       port;
    int                       beats;
    logic [NUM_REQ_PORTS-1:0] waiting;
  } entry_t;

  typedef enum int {
    CLASS_REQ,
    CLASS_RSPI,
    CLASS_DATI,
    CLASS_SNP,
    CLASS_RSPO,
    CLASS_DATO,
    CLASS_COUNT
  } class_e;

  int            seed;
  string         mode;
  int            errors;
  int unsigned   progress_cycle;
  int unsigned   serial;

  // Requesters
  int            req_credits       [NUM_REQ_PORTS];
  int            rspi_credits      [NUM_REQ_PORTS];
  int            dati_credits      [NUM_REQ_PORTS];
  queued_req_t   req_queue         [NUM_REQ_PORTS] [           $];
  lhn_rspi_t     rspi_queue        [NUM_REQ_PORTS] [           $];
  lhn_dat_t      dati_queue        [NUM_REQ_PORTS] [           $];
  logic          txn_busy          [NUM_REQ_PORTS] [  RequestIds];
  lhn_opcode_e   txn_opcode        [NUM_REQ_PORTS] [  RequestIds];
  logic          snp_ready_on;
  logic          rsp_ready_on;
  logic          dat_ready_on;
  int            dat_ready_percent;

  // Slices
  entry_t        entry             [   NUM_SLICES] [SliceEntries];
  lhn_rspo_msg_t rspo_queue        [   NUM_SLICES] [           $];
  lhn_dat_t      dato_queue        [   NUM_SLICES] [           $];
  lhn_snp_msg_t  snp_queue         [   NUM_SLICES] [           $];
  logic          slc_req_on;
  logic          slc_rsp_on;
  logic          slc_dat_on;
  logic          rspo_hold         [   NUM_SLICES];
  logic          dato_hold         [   NUM_SLICES];
  logic          snp_hold          [   NUM_SLICES];

  // Traffic knobs
  localparam int MixAll = 0;
  localparam int MixReadsOnly = 1;
  localparam int MixNoReads = 2;

  int            opcode_mix;
  int            req_percent;
  int            snoop_percent;
  int            background_percent;
  logic          backlog;

  // Scoreboard
  sent_req_t     pending_req        [   NUM_SLICES] [            $];
  lhn_rspi_msg_t expect_rspi        [NUM_REQ_PORTS] [   NUM_SLICES] [$];
  lhn_dati_msg_t expect_dati        [NUM_REQ_PORTS] [   NUM_SLICES] [$];
  lhn_snp_t      expect_snp         [   NUM_SLICES] [NUM_REQ_PORTS] [$];
  lhn_rspo_t     expect_rspo        [   NUM_SLICES] [    NUM_PORTS] [$];
  lhn_dat_t      expect_dato        [   NUM_SLICES] [    NUM_PORTS] [$];
  int            delivered          [  CLASS_COUNT];
  int            slice_order        [   NUM_SLICES] [            $];

  function automatic int urand(input int limit);
    return $urandom_range(limit - 1, 0);
  endfunction

  function automatic logic chance(input int percent);
    return urand(100) < percent;
  endfunction

  task automatic fail(input string message);
    errors++;
    $error("%s", message);
  endtask

  function automatic logic [PA_WIDTH-1:0] addr_for_slice(input int slice);
    logic [PA_WIDTH-1:0] addr;
    addr = PA_WIDTH'({$urandom(), $urandom()});
    addr[7:6] = addr[7:6] ^ slice_of(addr) ^ SLICE_ID_WIDTH'(slice);
    return addr;
  endfunction

  task automatic model_reset();
    for (int port = 0; port < NUM_REQ_PORTS; port++) begin
      req_credits[port]  = 0;
      rspi_credits[port] = 0;
      dati_credits[port] = 0;
      req_queue[port].delete();
      rspi_queue[port].delete();
      dati_queue[port].delete();
      for (int id = 0; id < RequestIds; id++) begin
        txn_busy[port][id] = 1'b0;
      end
    end
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      for (int index = 0; index < SliceEntries; index++) begin
        entry[slice][index].kind = ENTRY_FREE;
      end
      rspo_queue[slice].delete();
      dato_queue[slice].delete();
      snp_queue[slice].delete();
      pending_req[slice].delete();
      slice_order[slice].delete();
      rspo_hold[slice] = 1'b0;
      dato_hold[slice] = 1'b0;
      snp_hold[slice]  = 1'b0;
    end
    for (int index = 0; index < CLASS_COUNT; index++) begin
      delivered[index] = 0;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Requester model
  // ---------------------------------------------------------------------------

  task automatic new_request(input int port, input int slice, input lhn_opcode_e opcode,
                             input int unsigned send_at);
    int       id;
    int       free_ids[$];
    lhn_req_t req;
    for (id = 0; id < RequestIds; id++) begin
      if (!txn_busy[port][id]) begin
        free_ids.push_back(id);
      end
    end
    if (free_ids.size() == 0) begin
      return;
    end
    id                   = free_ids[urand(free_ids.size())];
    txn_busy[port][id]   = 1'b1;
    txn_opcode[port][id] = opcode;
    req                  = '0;
    req.addr             = addr_for_slice(slice);
    req.opcode           = opcode;
    req.txn_id           = TXN_ID_WIDTH'(id);
    req_queue[port].push_back('{req: req, send_at: send_at});
  endtask

  task automatic requester_take_rsp(input int port, input lhn_rspo_t rsp);
    int id;
    id = int'(rsp.txn_id);
    if (id >= RequestIds) begin
      return;
    end
    if (rsp.opcode == RSPO_WR_GO) begin
      for (int beat = 0; beat < BEATS_PER_LINE; beat++) begin
        lhn_dat_t dat;
        dat        = '0;
        dat.opcode = DAT_WRITE;
        dat.htid   = rsp.htid;
        dat.beat   = 1'(beat);
        dat.data   = DATA_WIDTH'({serial++, $urandom()});
        dati_queue[port].push_back(dat);
      end
    end
    txn_busy[port][id] = 1'b0;
  endtask

  task automatic requester_take_dat(input int port, input lhn_dat_t dat);
    int id;
    id = int'(dat.txn_id);
    if ((id < RequestIds) && dat.beat) begin
      lhn_rspi_t ack;
      ack        = '0;
      ack.opcode = RSPI_COMP_ACK;
      ack.htid   = dat.htid;
      rspi_queue[port].push_back(ack);
      txn_busy[port][id] = 1'b0;
    end
  endtask

  task automatic requester_take_snp(input int port, input lhn_snp_t snp);
    lhn_rspi_t rsp;
    rsp              = '0;
    rsp.opcode       = RSPI_SNP_RESP;
    rsp.htid         = snp.htid;
    rsp.data_to_home = (snp.opcode == SNP_INV_DATA) && chance(50);
    rspi_queue[port].push_back(rsp);
    if (rsp.data_to_home) begin
      for (int beat = 0; beat < BEATS_PER_LINE; beat++) begin
        lhn_dat_t dat;
        dat        = '0;
        dat.opcode = DAT_SNOOP;
        dat.htid   = snp.htid;
        dat.beat   = 1'(beat);
        dat.data   = DATA_WIDTH'({serial++, $urandom()});
        dati_queue[port].push_back(dat);
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Slice model
  // ---------------------------------------------------------------------------

  function automatic int free_entries(input int slice);
    int count;
    count = 0;
    for (int index = 0; index < SliceEntries; index++) begin
      count += int'(entry[slice][index].kind == ENTRY_FREE);
    end
    return count;
  endfunction

  function automatic int free_entry(input int slice);
    int candidates[$];
    for (int index = 0; index < SliceEntries; index++) begin
      if (entry[slice][index].kind == ENTRY_FREE) begin
        candidates.push_back(index);
      end
    end
    if (candidates.size() == 0) begin
      return -1;
    end
    return candidates[urand(candidates.size())];
  endfunction

  function automatic logic [HTID_WIDTH-1:0] htid_for(input int slice, input int index);
    return {SLICE_ID_WIDTH'(slice), ENTRY_WIDTH'(index)};
  endfunction

  function automatic lhn_rspo_msg_t make_rspo(
      input int slice, input int port, input lhn_rspo_opcode_e opcode,
      input logic [TXN_ID_WIDTH-1:0] txn_id, input logic [HTID_WIDTH-1:0] htid);
    lhn_rspo_msg_t msg;
    msg            = '0;
    msg.rsp.opcode = opcode;
    msg.rsp.txn_id = txn_id;
    msg.rsp.htid   = htid;
    msg.rsp.slice  = SLICE_ID_WIDTH'(slice);
    msg.rsp.state  = lhn_cstate_e'(serial++ % 5);
    msg.tgt_port   = PORT_ID_WIDTH'(port);
    return msg;
  endfunction

  function automatic lhn_dat_t make_dato(input int slice, input int port,
                                         input logic [TXN_ID_WIDTH-1:0] txn_id,
                                         input logic [HTID_WIDTH-1:0] htid, input logic beat);
    lhn_dat_t dat;
    dat          = '0;
    dat.opcode   = DAT_READ;
    dat.txn_id   = txn_id;
    dat.htid     = htid;
    dat.tgt_port = PORT_ID_WIDTH'(port);
    dat.beat     = beat;
    dat.be       = '1;
    dat.data     = DATA_WIDTH'({serial++, $urandom(), $urandom()});
    return dat;
  endfunction

  task automatic slice_take_req(input int slice, input lhn_req_msg_t msg);
    int                    index;
    int                    port;
    logic [HTID_WIDTH-1:0] htid;
    port = int'(msg.src_port);
    case (msg.req.opcode)
      OP_RD_SHARED: begin
        index = free_entry(slice);
        htid = htid_for(slice, index);
        entry[slice][index].kind = ENTRY_READ;
        entry[slice][index].port = port;
        for (int beat = 0; beat < BEATS_PER_LINE; beat++) begin
          dato_queue[slice].push_back(make_dato(slice, port, msg.req.txn_id, htid, 1'(beat)));
        end
      end
      OP_WB_DIRTY: begin
        index = free_entry(slice);
        htid = htid_for(slice, index);
        entry[slice][index].kind = ENTRY_WRITEBACK;
        entry[slice][index].port = port;
        entry[slice][index].beats = BEATS_PER_LINE;
        rspo_queue[slice].push_back(make_rspo(slice, port, RSPO_WR_GO, msg.req.txn_id, htid));
      end
      default: begin
        rspo_queue[slice].push_back(make_rspo(slice, port, RSPO_COMP, msg.req.txn_id, '0));
      end
    endcase
  endtask

  task automatic slice_new_snoop(input int slice);
    int           index;
    lhn_snp_msg_t msg;
    if (free_entries(slice) < 2) begin
      return;
    end
    index             = free_entry(slice);
    msg               = '0;
    msg.snp.opcode    = chance(50) ? SNP_INV_DATA : SNP_INV;
    msg.snp.htid      = htid_for(slice, index);
    msg.snp.line_addr = LINE_ADDR_WIDTH'({serial++, $urandom()});
    msg.targets       = NUM_REQ_PORTS'($urandom());
    if (msg.targets == '0) begin
      msg.targets[urand(NUM_REQ_PORTS)] = 1'b1;
    end
    entry[slice][index].kind    = ENTRY_SNOOP;
    entry[slice][index].waiting = msg.targets;
    entry[slice][index].beats   = 0;
    snp_queue[slice].push_back(msg);
  endtask

  task automatic slice_background(input int slice);
    int port;
    port = backlog ? urand(NUM_REQ_PORTS) : urand(NUM_PORTS);
    if (!backlog && chance(50)) begin
      rspo_queue[slice].push_back(
          make_rspo(
          slice, port, RSPO_COMP, TXN_ID_WIDTH'(RequestIds + urand(RequestIds)), htid_for(slice, 0)
          ));
    end else begin
      logic [TXN_ID_WIDTH-1:0] txn_id;
      txn_id = TXN_ID_WIDTH'(RequestIds + urand(RequestIds));
      for (int beat = 0; beat < BEATS_PER_LINE; beat++) begin
        dato_queue[slice].push_back(make_dato(slice, port, txn_id, htid_for(slice, 0), 1'(beat)));
      end
    end
  endtask

  task automatic slice_take_rspi(input int slice, input lhn_rspi_msg_t msg);
    int index;
    int port;
    index = int'(msg.rsp.htid[ENTRY_WIDTH-1:0]);
    port  = int'(msg.src_port);
    if (msg.rsp.opcode == RSPI_COMP_ACK) begin
      if ((entry[slice][index].kind != ENTRY_READ) || (entry[slice][index].port != port)) begin
        fail($sformatf("slice %0d entry %0d got an unexpected COMP_ACK", slice, index));
      end
      entry[slice][index].kind = ENTRY_FREE;
    end else begin
      if ((entry[slice][index].kind != ENTRY_SNOOP) || !entry[slice][index].waiting[port]) begin
        fail($sformatf("slice %0d entry %0d got an unexpected SNP_RESP from %0d", slice, index, port
             ));
      end
      entry[slice][index].waiting[port] = 1'b0;
      if (msg.rsp.data_to_home) begin
        entry[slice][index].beats += BEATS_PER_LINE;
      end
      if ((entry[slice][index].waiting == '0) && (entry[slice][index].beats == 0)) begin
        entry[slice][index].kind = ENTRY_FREE;
      end
    end
  endtask

  task automatic slice_take_dati(input int slice, input lhn_dati_msg_t msg);
    int index;
    index = int'(msg.dat.htid[ENTRY_WIDTH-1:0]);
    entry[slice][index].beats--;
    if ((entry[slice][index].kind == ENTRY_WRITEBACK) && (entry[slice][index].beats == 0)) begin
      entry[slice][index].kind = ENTRY_FREE;
    end else if ((entry[slice][index].kind == ENTRY_SNOOP) && (entry[slice][index].beats == 0)
                 && (entry[slice][index].waiting == '0)) begin
      entry[slice][index].kind = ENTRY_FREE;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Monitor
  // ---------------------------------------------------------------------------

  initial
    forever begin
      @(posedge clk);
      if (rst_n) begin
        for (int port = 0; port < NUM_REQ_PORTS; port++) begin
          req_credits[port] += int'(hn_rn_req_credit[port]);
          rspi_credits[port] += int'(hn_rn_rsp_credit[port]);
          dati_credits[port] += int'(hn_rn_dat_credit[port]);
        end

        // Slice side, inbound classes
        for (int slice = 0; slice < NUM_SLICES; slice++) begin
          if (fab_slc_req_valid[slice] && slc_fab_req_ready[slice]) begin
            int best;
            progress_cycle = cycle;
            delivered[CLASS_REQ]++;
            best = -1;
            for (int index = 0; index < pending_req[slice].size(); index++) begin
              if ((best < 0) || (pending_req[slice][index].cycle < pending_req[slice][best].cycle)
                || ((pending_req[slice][index].cycle == pending_req[slice][best].cycle)
                    && (pending_req[slice][index].port < pending_req[slice][best].port))) begin
                best = index;
              end
            end
            if ((best < 0) || (pending_req[slice][best].msg != fab_slc_req[slice])) begin
              fail($sformatf(
                   "slice %0d got request from port %0d stamp %0d out of acceptance order",
                   slice,
                   fab_slc_req[slice].src_port,
                   fab_slc_req[slice].stamp
                   ));
            end else begin
              pending_req[slice].delete(best);
              slice_order[slice].push_back(int'(fab_slc_req[slice].src_port));
              slice_take_req(slice, fab_slc_req[slice]);
            end
          end

          if (fab_slc_rsp_valid[slice] && slc_fab_rsp_ready[slice]) begin
            int port;
            progress_cycle = cycle;
            delivered[CLASS_RSPI]++;
            port = int'(fab_slc_rsp[slice].src_port);
            if ((expect_rspi[port][slice].size() == 0)
              || (expect_rspi[port][slice][0] != fab_slc_rsp[slice])) begin
              fail($sformatf("slice %0d got RSP in %p not expected", slice, fab_slc_rsp[slice]));
            end else begin
              void'(expect_rspi[port][slice].pop_front());
              slice_take_rspi(slice, fab_slc_rsp[slice]);
            end
          end

          if (fab_slc_dat_valid[slice] && slc_fab_dat_ready[slice]) begin
            int port;
            progress_cycle = cycle;
            delivered[CLASS_DATI]++;
            port = int'(fab_slc_dat[slice].src_port);
            if ((expect_dati[port][slice].size() == 0)
              || (expect_dati[port][slice][0] != fab_slc_dat[slice])) begin
              fail($sformatf("slice %0d got DAT in %p not expected", slice, fab_slc_dat[slice]));
            end else begin
              void'(expect_dati[port][slice].pop_front());
              slice_take_dati(slice, fab_slc_dat[slice]);
            end
          end

          // Slice side, outbound classes
          if (slc_fab_snp_valid[slice] && fab_slc_snp_ready[slice]) begin
            lhn_snp_msg_t msg;
            msg = snp_queue[slice].pop_front();
            for (int port = 0; port < NUM_REQ_PORTS; port++) begin
              if (msg.targets[port]) begin
                expect_snp[slice][port].push_back(msg.snp);
              end
            end
          end
          if (slc_fab_rsp_valid[slice] && fab_slc_rsp_ready[slice]) begin
            lhn_rspo_msg_t msg;
            msg = rspo_queue[slice].pop_front();
            expect_rspo[slice][msg.tgt_port].push_back(msg.rsp);
          end
          if (slc_fab_dat_valid[slice] && fab_slc_dat_ready[slice]) begin
            lhn_dat_t dat;
            dat = dato_queue[slice].pop_front();
            expect_dato[slice][dat.tgt_port].push_back(dat);
          end
          rspo_hold[slice] = slc_fab_rsp_valid[slice] && !fab_slc_rsp_ready[slice];
          dato_hold[slice] = slc_fab_dat_valid[slice] && !fab_slc_dat_ready[slice];
          snp_hold[slice]  = slc_fab_snp_valid[slice] && !fab_slc_snp_ready[slice];
        end

        // Requester side
        for (int port = 0; port < NUM_PORTS; port++) begin
          logic      rsp_taken;
          lhn_rspo_t rsp;
          logic      dat_taken;
          lhn_dat_t  dat;
          if (port < NUM_REQ_PORTS) begin
            rsp_taken = hn_rn_rsp_valid[port] && rn_hn_rsp_ready[port];
            rsp       = hn_rn_rsp[port];
            dat_taken = hn_rn_dat_valid[port] && rn_hn_dat_ready[port];
            dat       = hn_rn_dat[port];
          end else begin
            rsp_taken = fab_port_rspo_valid[port] && port_fab_rspo_ready[port];
            rsp       = fab_port_rspo[port];
            dat_taken = fab_port_dato_valid[port] && port_fab_dato_ready[port];
            dat       = fab_port_dato[port];
          end
          if (rsp_taken) begin
            int slice;
            progress_cycle = cycle;
            delivered[CLASS_RSPO]++;
            slice = int'(rsp.slice);
            if ((expect_rspo[slice][port].size() == 0) || (expect_rspo[slice][port][0] != rsp)) begin
              fail($sformatf("port %0d got RSP out %p not expected", port, rsp));
            end else begin
              void'(expect_rspo[slice][port].pop_front());
              if (port < NUM_REQ_PORTS) begin
                requester_take_rsp(port, rsp);
              end
            end
          end
          if (dat_taken) begin
            int slice;
            progress_cycle = cycle;
            delivered[CLASS_DATO]++;
            slice = int'(dat.htid[HTID_WIDTH-1-:SLICE_ID_WIDTH]);
            if ((expect_dato[slice][port].size() == 0) || (expect_dato[slice][port][0] != dat)) begin
              fail($sformatf("port %0d got DAT out not expected", port));
            end else begin
              void'(expect_dato[slice][port].pop_front());
              if (port < NUM_REQ_PORTS) begin
                requester_take_dat(port, dat);
              end
            end
          end
          if ((port < NUM_REQ_PORTS) && hn_rn_snp_valid[port] && rn_hn_snp_ready[port]) begin
            int slice;
            progress_cycle = cycle;
            delivered[CLASS_SNP]++;
            slice = int'(hn_rn_snp[port].htid[HTID_WIDTH-1-:SLICE_ID_WIDTH]);
            if ((expect_snp[slice][port].size() == 0)
              || (expect_snp[slice][port][0] != hn_rn_snp[port])) begin
              fail($sformatf("port %0d got SNP %p not expected", port, hn_rn_snp[port]));
            end else begin
              void'(expect_snp[slice][port].pop_front());
              requester_take_snp(port, hn_rn_snp[port]);
            end
          end
        end
      end
    end

  // ---------------------------------------------------------------------------
  // Drivers
  // ---------------------------------------------------------------------------

  logic generating;

  task automatic send_request(input int port);
    lhn_req_t  req;
    sent_req_t item;
    req = req_queue[port].pop_front().req;
    req_credits[port]--;
    rn_hn_req_valid[port] <= 1'b1;
    rn_hn_req[port]       <= req;
    item.cycle        = cycle;
    item.port         = port;
    item.msg.req      = req;
    item.msg.src_port = PORT_ID_WIDTH'(port);
    item.msg.stamp    = fab_port_stamp;
    pending_req[slice_of(req.addr)].push_back(item);
  endtask

  initial
    forever begin
      @(negedge clk);
      rn_hn_req_valid <= '0;
      rn_hn_rsp_valid <= '0;
      rn_hn_dat_valid <= '0;
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (port < NUM_REQ_PORTS) begin
          rn_hn_snp_ready[port] <= snp_ready_on && chance(85);
          rn_hn_rsp_ready[port] <= rsp_ready_on && chance(85);
          rn_hn_dat_ready[port] <= dat_ready_on && chance(dat_ready_percent);
        end else begin
          port_fab_rspo_ready[port] <= rsp_ready_on && chance(85);
          port_fab_dato_ready[port] <= dat_ready_on && chance(dat_ready_percent);
        end
      end
      for (int slice = 0; slice < NUM_SLICES; slice++) begin
        slc_fab_req_ready[slice] <= slc_req_on && chance(80) && (free_entries(slice) > 0);
        slc_fab_rsp_ready[slice] <= slc_rsp_on && chance(90);
        slc_fab_dat_ready[slice] <= slc_dat_on && chance(90);
        slc_fab_snp_valid[slice] <= 1'b0;
        slc_fab_rsp_valid[slice] <= 1'b0;
        slc_fab_dat_valid[slice] <= 1'b0;
      end

      if (rst_n && init_done) begin
        for (int port = 0; port < NUM_REQ_PORTS; port++) begin
          if (generating && (req_queue[port].size() < 2) && chance(req_percent)) begin
            int          slice;
            lhn_opcode_e opcode;
            slice  = urand(NUM_SLICES);
            opcode = chance(70) ? OP_EVICT : (chance(50) ? OP_RD_SHARED : OP_WB_DIRTY);
            if (opcode_mix == MixReadsOnly) begin
              opcode = OP_RD_SHARED;
            end else if ((opcode_mix == MixNoReads) && (opcode == OP_RD_SHARED)) begin
              opcode = OP_EVICT;
            end
            new_request(port, slice, opcode, 0);
          end
          if ((req_credits[port] > 0) && (req_queue[port].size() > 0)
            && (req_queue[port][0].send_at <= cycle)) begin
            send_request(port);
          end
          if ((rspi_credits[port] > 0) && (rspi_queue[port].size() > 0)) begin
            lhn_rspi_t rsp;
            rsp = rspi_queue[port].pop_front();
            rspi_credits[port]--;
            rn_hn_rsp_valid[port] <= 1'b1;
            rn_hn_rsp[port]       <= rsp;
            expect_rspi[port][rsp.htid[HTID_WIDTH-1-:SLICE_ID_WIDTH]].push_back(
                '{rsp: rsp, src_port: PORT_ID_WIDTH'(port)});
          end
          if ((dati_credits[port] > 0) && (dati_queue[port].size() > 0)) begin
            lhn_dat_t dat;
            dat = dati_queue[port].pop_front();
            dati_credits[port]--;
            rn_hn_dat_valid[port] <= 1'b1;
            rn_hn_dat[port]       <= dat;
            expect_dati[port][dat.htid[HTID_WIDTH-1-:SLICE_ID_WIDTH]].push_back(
                '{dat: dat, src_port: PORT_ID_WIDTH'(port)});
          end
        end

        for (int slice = 0; slice < NUM_SLICES; slice++) begin
          if (generating && chance(snoop_percent) && (snp_queue[slice].size() < 4)) begin
            slice_new_snoop(slice);
          end
          if (generating && (backlog ? (dato_queue[slice].size() < 8) : chance(
                  background_percent
              ))) begin
            slice_background(slice);
          end
          if ((rspo_queue[slice].size() > 0) && (rspo_hold[slice] || chance(90))) begin
            slc_fab_rsp_valid[slice] <= 1'b1;
            slc_fab_rsp[slice]       <= rspo_queue[slice][0];
          end
          if ((dato_queue[slice].size() > 0) && (dato_hold[slice] || backlog || chance(90))) begin
            slc_fab_dat_valid[slice] <= 1'b1;
            slc_fab_dat[slice]       <= dato_queue[slice][0];
          end
          if ((snp_queue[slice].size() > 0) && (snp_hold[slice] || chance(90))) begin
            slc_fab_snp_valid[slice] <= 1'b1;
            slc_fab_snp[slice]       <= snp_queue[slice][0];
          end
        end
      end
    end

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // ---------------------------------------------------------------------------
  // Phases
  // ---------------------------------------------------------------------------

  function automatic logic drained();
    logic busy;
    busy = 1'b0;
    for (int port = 0; port < NUM_REQ_PORTS; port++) begin
      busy = busy || (req_queue[port].size() != 0) || (rspi_queue[port].size() != 0)
           || (dati_queue[port].size() != 0);
      for (int id = 0; id < RequestIds; id++) begin
        busy = busy || txn_busy[port][id];
      end
    end
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      busy = busy || (rspo_queue[slice].size() != 0) || (dato_queue[slice].size() != 0)
           || (snp_queue[slice].size() != 0) || (pending_req[slice].size() != 0);
      for (int index = 0; index < SliceEntries; index++) begin
        busy = busy || (entry[slice][index].kind != ENTRY_FREE);
      end
      for (int port = 0; port < NUM_PORTS; port++) begin
        busy = busy || (expect_rspo[slice][port].size() != 0)
             || (expect_dato[slice][port].size() != 0);
        if (port < NUM_REQ_PORTS) begin
          busy = busy || (expect_snp[slice][port].size() != 0)
               || (expect_rspi[port][slice].size() != 0) || (expect_dati[port][slice].size() != 0);
        end
      end
    end
    return !busy;
  endfunction

  task automatic drain();
    generating = 1'b0;
    repeat (4) @(posedge clk);
    while (!drained()) begin
      @(posedge clk);
    end
    repeat (10) @(posedge clk);
  endtask

  task automatic open_all();
    snp_ready_on      = 1'b1;
    rsp_ready_on      = 1'b1;
    dat_ready_on      = 1'b1;
    slc_req_on        = 1'b1;
    slc_rsp_on        = 1'b1;
    slc_dat_on        = 1'b1;
    dat_ready_percent = 85;
  endtask

  // Ports take turns one cycle apart in a random order, sometimes two in a cycle
  task automatic run_order();
    for (int round = 0; round < 40; round++) begin
      int          order   [NUM_REQ_PORTS];
      int          slice;
      int unsigned send_at;
      slice = urand(NUM_SLICES);
      for (int port = 0; port < NUM_REQ_PORTS; port++) begin
        order[port] = port;
      end
      order.shuffle();
      slice_order[slice].delete();
      slc_req_on = (round % 2 == 0);
      @(negedge clk);
      send_at = cycle + 2;
      for (int index = 0; index < NUM_REQ_PORTS; index++) begin
        new_request(order[index], slice, OP_EVICT, send_at);
        if (!chance(20)) begin
          send_at++;
        end
      end
      repeat (NUM_REQ_PORTS + 4) @(posedge clk);
      slc_req_on = 1'b1;
      while (slice_order[slice].size() < NUM_REQ_PORTS) begin
        @(posedge clk);
      end
      drain();
    end
  endtask

  // Every port queues several requests for one slice, interleaved with the
  // other ports' requests, while the slice holds its ready low half the rounds
  task automatic run_order_burst();
    for (int round = 0; round < 20; round++) begin
      int          order   [NUM_REQ_PORTS];
      int          slice;
      int unsigned send_at;
      slice = urand(NUM_SLICES);
      slice_order[slice].delete();
      slc_req_on = (round % 2 == 0);
      @(negedge clk);
      send_at = cycle + 2;
      for (int depth = 0; depth < OrderDepth; depth++) begin
        for (int port = 0; port < NUM_REQ_PORTS; port++) begin
          order[port] = port;
        end
        order.shuffle();
        for (int index = 0; index < NUM_REQ_PORTS; index++) begin
          new_request(order[index], slice, OP_EVICT, send_at);
          if (chance(50)) begin
            send_at++;
          end
        end
      end
      repeat (OrderDepth * NUM_REQ_PORTS + 4) @(posedge clk);
      slc_req_on = 1'b1;
      while (slice_order[slice].size() < OrderDepth * NUM_REQ_PORTS) begin
        @(posedge clk);
      end
      drain();
    end
  endtask

  // Each class in turn is stopped at its sink while the others run
  task automatic run_independence();
    string names[CLASS_COUNT] = '{"REQ", "RSP in", "DAT in", "SNP", "RSP out", "DAT out"};
    for (int blocked = 0; blocked < CLASS_COUNT; blocked++) begin
      int count_start[CLASS_COUNT];
      open_all();
      opcode_mix = (blocked == CLASS_RSPO) ? MixReadsOnly
                 : (blocked == CLASS_DATO) ? MixNoReads : MixAll;
      // Reads alone would ask more of each slice's DAT out than one beat per cycle
      req_percent = (blocked == CLASS_RSPO) ? 8 : 20;
      generating = 1'b1;
      repeat (200) @(posedge clk);
      case (blocked)
        CLASS_REQ:  slc_req_on = 1'b0;
        CLASS_RSPI: slc_rsp_on = 1'b0;
        CLASS_DATI: slc_dat_on = 1'b0;
        CLASS_SNP:  snp_ready_on = 1'b0;
        CLASS_RSPO: rsp_ready_on = 1'b0;
        default:    dat_ready_on = 1'b0;
      endcase
      // Let the stopped class fill every queue behind it, then measure
      repeat (100) @(posedge clk);
      for (int index = 0; index < CLASS_COUNT; index++) begin
        count_start[index] = delivered[index];
      end
      repeat (300) @(posedge clk);
      for (int index = 0; index < CLASS_COUNT; index++) begin
        int moved;
        moved = delivered[index] - count_start[index];
        $display("stopped %-7s: %-7s moved %0d", names[blocked], names[index], moved);
        if ((index == blocked) && (moved != 0)) begin
          fail($sformatf("%s moved while stopped", names[index]));
        end else if ((index != blocked) && (moved < 100)) begin
          fail(
              $sformatf(
              "%s moved only %0d messages while %s was stopped", names[index], moved, names[blocked]
              ));
        end
      end
      open_all();
      drain();
    end
  endtask

  task automatic run_throughput();
    int unsigned window;
    int          count_start;
    real         rate;
    window = 20000;
    open_all();
    dat_ready_percent = 90;
    req_percent       = 0;
    snoop_percent     = 0;
    backlog           = 1'b1;
    generating        = 1'b1;
    repeat (2000) @(posedge clk);
    count_start = delivered[CLASS_DATO];
    repeat (window) @(posedge clk);
    rate = real'(delivered[CLASS_DATO] - count_start) / real'(window) / real'(NUM_SLICES);
    $display("DAT out throughput: %0.3f beats per slice per cycle (target 0.800)", rate);
    if (rate < 0.8) begin
      fail($sformatf("DAT out throughput %0.3f is below 0.8 beats per slice per cycle", rate));
    end
    backlog = 1'b0;
    drain();
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    if (!$value$plusargs("mode=%s", mode)) begin
      mode = "mixed";
    end
    void'($urandom(seed));
    errors             = 0;
    opcode_mix         = MixAll;
    cycle              = 0;
    serial             = 0;
    progress_cycle     = 0;
    generating         = 1'b0;
    backlog            = 1'b0;
    req_percent        = 20;
    snoop_percent      = 10;
    background_percent = 20;
    init_done          = 1'b0;
    open_all();
    model_reset();
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (10) @(negedge clk);
    init_done = 1'b1;
    repeat (10) @(negedge clk);

    case (mode)
      "order": begin
        req_percent        = 0;
        snoop_percent      = 0;
        background_percent = 0;
        run_order();
      end
      "order_burst": begin
        req_percent        = 0;
        snoop_percent      = 0;
        background_percent = 0;
        run_order_burst();
      end
      "snoop": begin
        req_percent        = 0;
        snoop_percent      = 60;
        background_percent = 0;
        generating         = 1'b1;
        repeat (20000) @(posedge clk);
        drain();
      end
      "independence": begin
        run_independence();
      end
      "throughput": begin
        run_throughput();
      end
      default: begin
        generating = 1'b1;
        repeat (30000) @(posedge clk);
        drain();
      end
    endcase

    for (int index = 0; index < CLASS_COUNT; index++) begin
      $display("class %0d delivered %0d messages", index, delivered[index]);
    end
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
