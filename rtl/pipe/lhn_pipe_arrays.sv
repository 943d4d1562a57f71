// -----------------------------------------------------------------------------
// lhn_pipe_arrays.sv
// Banked SF, SLC tag and pseudo-LRU arrays
// -----------------------------------------------------------------------------

module lhn_pipe_arrays
  import lhn_pkg::*;
  import lhn_pipe_pkg::*;
(
    input  logic clk,
    input  logic rst_n,
    output logic init_done,

    // Read of one bank in P1, data in P2
    input  logic                                           read_p1,
    input  logic [     BANK_WIDTH-1:0]                     read_bank_p1,
    input  logic [ SF_INDEX_WIDTH-1:0]                     read_sf_index_p1,
    input  logic [SLC_INDEX_WIDTH-1:0]                     read_slc_index_p1,
    output logic [        SF_WAYS-1:0][ SF_CODE_WIDTH-1:0] sf_code_p2,
    output logic [       SLC_WAYS-1:0][TAG_CODE_WIDTH-1:0] tag_code_p2,
    output logic [     PLRU_WIDTH-1:0]                     plru_p2,

    // Write of one bank in P4
    input logic [     BANK_WIDTH-1:0]                     write_bank_p4,
    input logic [ SF_INDEX_WIDTH-1:0]                     write_sf_index_p4,
    input logic [SLC_INDEX_WIDTH-1:0]                     write_slc_index_p4,
    input logic [        SF_WAYS-1:0]                     sf_write_p4,
    input logic [        SF_WAYS-1:0][ SF_CODE_WIDTH-1:0] sf_code_p4,
    input logic [       SLC_WAYS-1:0]                     tag_write_p4,
    input logic [       SLC_WAYS-1:0][TAG_CODE_WIDTH-1:0] tag_code_p4,
    input logic                                           plru_write_p4,
    input logic [     PLRU_WIDTH-1:0]                     plru_p4
);

  // ---------------------------------------------------------------------------
  // Initialization
  // ---------------------------------------------------------------------------

  localparam logic [SF_INDEX_WIDTH-1:0] LastInitIndex = SF_INDEX_WIDTH'(SF_BANK_SETS - 1);

  logic [ SF_INDEX_WIDTH-1:0] init_index_q;
  logic                       init_done_q;
  logic                       init_active;
  logic                       init_slc_active;
  logic [ SF_CHECK_WIDTH-1:0] sf_empty_check;
  logic [TAG_CHECK_WIDTH-1:0] tag_empty_check;
  logic [  SF_CODE_WIDTH-1:0] sf_empty_code;
  logic [ TAG_CODE_WIDTH-1:0] tag_empty_code;

  // Every bank writes set index init_index_q, the SLC arrays only in the first half
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_index_q <= '0;
      init_done_q  <= 1'b0;
    end else if (init_active) begin
      init_index_q <= init_index_q + 1'b1;
      init_done_q  <= init_index_q == LastInitIndex;
    end
  end

  assign init_active     = !init_done_q;
  assign init_slc_active = init_active && (32'(init_index_q) < SLC_BANK_SETS);
  assign init_done       = init_done_q;

  lhn_secded_enc #(
      .DATA_WIDTH (SF_DATA_WIDTH),
      .CHECK_WIDTH(SF_CHECK_WIDTH)
  ) u_sf_empty_enc (
      .data  ('0),
      .poison(1'b0),
      .check (sf_empty_check)
  );

  lhn_secded_enc #(
      .DATA_WIDTH (TAG_DATA_WIDTH),
      .CHECK_WIDTH(TAG_CHECK_WIDTH)
  ) u_tag_empty_enc (
      .data  ('0),
      .poison(1'b0),
      .check (tag_empty_check)
  );

  assign sf_empty_code  = {sf_empty_check, SF_DATA_WIDTH'(0)};
  assign tag_empty_code = {tag_empty_check, TAG_DATA_WIDTH'(0)};

  // ---------------------------------------------------------------------------
  // Banks
  // ---------------------------------------------------------------------------

  logic [NUM_BANKS-1:0][   SF_WAYS-1:0][ SF_CODE_WIDTH-1:0] sf_read_data;
  logic [NUM_BANKS-1:0][  SLC_WAYS-1:0][TAG_CODE_WIDTH-1:0] tag_read_data;
  logic [NUM_BANKS-1:0][PLRU_WIDTH-1:0]                     plru_read_data;

  // Each RAM's data is gated into P2 by a flop of its own P1 read and the
  // banks are ORed, so that no bank select is decoded on the P2 path.

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    logic                       bank_read;
    logic                       bank_write;
    logic [ SF_INDEX_WIDTH-1:0] sf_index;
    logic [SLC_INDEX_WIDTH-1:0] slc_index;

    // The tracker keeps a P1 read off the bank that P4 writes
    assign bank_read = read_p1 && (read_bank_p1 == BANK_WIDTH'(bank));
    assign bank_write = write_bank_p4 == BANK_WIDTH'(bank);
    assign sf_index = init_active ? init_index_q : bank_read ? read_sf_index_p1 : write_sf_index_p4;
    assign slc_index  = init_active ? init_index_q[SLC_INDEX_WIDTH-1:0] :
                        bank_read   ? read_slc_index_p1 : write_slc_index_p4;

    for (genvar way = 0; way < SF_WAYS; way++) begin : g_sf_way
      logic sf_enable;
      logic sf_write;

      assign sf_write  = init_active || (!bank_read && bank_write && sf_write_p4[way]);
      assign sf_enable = bank_read || sf_write;

      logic                     sf_read_q;
      logic [SF_CODE_WIDTH-1:0] sf_ram_data;

      lhn_ram_sp #(
          .WIDTH(SF_CODE_WIDTH),
          .DEPTH(SF_BANK_SETS)
      ) u_sf_ram (
          .clk         (clk),
          .enable      (sf_enable),
          .write_enable(sf_write),
          .write_mask  (1'b1),
          .address     (sf_index),
          .write_data  (init_active ? sf_empty_code : sf_code_p4[way]),
          .read_data   (sf_ram_data)
      );

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          sf_read_q <= 1'b0;
        end else begin
          sf_read_q <= bank_read && !init_active;
        end
      end

      assign sf_read_data[bank][way] = sf_read_q ? sf_ram_data : '0;
    end

    for (genvar way = 0; way < SLC_WAYS; way++) begin : g_tag_way
      logic tag_enable;
      logic tag_write;

      assign tag_write  = init_slc_active || (!init_active && !bank_read && bank_write &&
                                              tag_write_p4[way]);
      assign tag_enable = (bank_read && !init_active) || tag_write;

      logic                      tag_read_q;
      logic [TAG_CODE_WIDTH-1:0] tag_ram_data;

      lhn_ram_sp #(
          .WIDTH(TAG_CODE_WIDTH),
          .DEPTH(SLC_BANK_SETS)
      ) u_tag_ram (
          .clk         (clk),
          .enable      (tag_enable),
          .write_enable(tag_write),
          .write_mask  (1'b1),
          .address     (slc_index),
          .write_data  (init_active ? tag_empty_code : tag_code_p4[way]),
          .read_data   (tag_ram_data)
      );

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          tag_read_q <= 1'b0;
        end else begin
          tag_read_q <= bank_read && !init_active;
        end
      end

      assign tag_read_data[bank][way] = tag_read_q ? tag_ram_data : '0;
    end

    // Pseudo-LRU bits carry no check bits, because a wrong bit only changes a victim choice
    logic plru_enable;
    logic plru_write;

    assign plru_write  = init_slc_active || (!init_active && !bank_read && bank_write &&
                                             plru_write_p4);
    assign plru_enable = (bank_read && !init_active) || plru_write;

    logic                  plru_read_q;
    logic [PLRU_WIDTH-1:0] plru_ram_data;

    lhn_ram_sp #(
        .WIDTH(PLRU_WIDTH),
        .DEPTH(SLC_BANK_SETS)
    ) u_plru_ram (
        .clk         (clk),
        .enable      (plru_enable),
        .write_enable(plru_write),
        .write_mask  (1'b1),
        .address     (slc_index),
        .write_data  (init_active ? '0 : plru_p4),
        .read_data   (plru_ram_data)
    );

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        plru_read_q <= 1'b0;
      end else begin
        plru_read_q <= bank_read && !init_active;
      end
    end

    assign plru_read_data[bank] = plru_read_q ? plru_ram_data : '0;
  end

  // ---------------------------------------------------------------------------
  // Read data of the bank read in P1
  // ---------------------------------------------------------------------------

  always_comb begin
    sf_code_p2  = '0;
    tag_code_p2 = '0;
    plru_p2     = '0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      sf_code_p2  = sf_code_p2 | sf_read_data[bank];
      tag_code_p2 = tag_code_p2 | tag_read_data[bank];
      plru_p2     = plru_p2 | plru_read_data[bank];
    end
  end

endmodule
