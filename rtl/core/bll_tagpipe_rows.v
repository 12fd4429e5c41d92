`include "bll_defs.vh"

// Row updates of the tag and SRRIP banks. A row decided at T4 is encoded in
// the write stage and queued for its bank, and the queue writes it in a cycle
// that no lookup takes. After reset the init walk clears every row first.
// The bank controls are registered, so every access reaches the RAM one cycle
// after its T0 decision and the read data is back in T2.
module bll_tagpipe_rows #(
    parameter integer SET_W = 11
) (
    input  wire clk,
    input  wire rst_n,
    output wire init_done,

    // row decided at T4
    input wire                                  row_write,
    input wire                                  row_tag,
    input wire [                   `BLL_LINE_W-1:0] row_line,
    input wire [`BLL_WAYS*`BLL_TAG_ENTRY_W-1:0] row_entries,
    input wire [     `BLL_WAYS*`BLL_RRPV_W-1:0] row_rrpv,

    // lookup granted at T0
    input wire             lookup_valid,
    input wire [SET_W-1:0] lookup_set,

    // bank ports
    output wire [                          `BLL_BANKS-1:0] ram_en,
    output wire [                          `BLL_BANKS-1:0] ram_we,
    output wire [                `BLL_BANKS*(SET_W-2)-1:0] ram_addr,
    output wire [`BLL_BANKS*`BLL_WAYS*`BLL_TAG_CODE_W-1:0] ram_tag_wdata,
    output wire [    `BLL_BANKS*`BLL_WAYS*`BLL_RRPV_W-1:0] ram_rrpv_wdata,

    // write stage and queue state for the interlock
    input  wire [      `BLL_BANKS*`BLL_TAG_WQ_DEPTH-1:0] slot_needed,
    output wire                                          wr_valid,
    output wire                                          wr_tag,
    output wire [                           `BLL_LINE_W-1:0] wr_line,
    output wire [                `BLL_WAYS*`BLL_RRPV_W-1:0] wr_rrpv,
    output wire [      `BLL_BANKS*`BLL_TAG_WQ_DEPTH-1:0] slot_valid_all,
    output wire [      `BLL_BANKS*`BLL_TAG_WQ_DEPTH-1:0] slot_tag_all,
    output wire [`BLL_BANKS*`BLL_TAG_WQ_DEPTH*SET_W-1:0] slot_set_all,
    output wire [`BLL_BANKS*`BLL_TAG_WQ_DEPTH*`BLL_WAYS*`BLL_RRPV_W-1:0] slot_rrpv_all,
    output wire [                      `BLL_BANKS*3-1:0] wq_count_all,
    output wire [                        `BLL_BANKS-1:0] wq_force
);

  localparam integer ROW_W = SET_W - 2;
  localparam integer ROWS = 1 << ROW_W;
  localparam integer WAYS = `BLL_WAYS;
  localparam integer BANKS = `BLL_BANKS;
  localparam integer ENTRY_W = `BLL_TAG_ENTRY_W;
  localparam integer ECC_W = `BLL_TAG_ECC_W;
  localparam integer CODE_W = `BLL_TAG_CODE_W;
  localparam integer ENTRY_ROW_W = WAYS * ENTRY_W;
  localparam integer TAG_ROW_W = WAYS * CODE_W;
  localparam integer RRPV_ROW_W = WAYS * `BLL_RRPV_W;
  localparam integer WQ_DEPTH = `BLL_TAG_WQ_DEPTH;
  localparam integer LAST_ROW_VALUE = ROWS - 1;
  localparam [ROW_W-1:0] LAST_ROW = LAST_ROW_VALUE[ROW_W-1:0];

  // Init walk, done once the last registered clear has reached the banks
  reg init_active_reg;
  reg init_done_reg;
  reg [ROW_W-1:0] init_row_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      init_active_reg <= 1'b1;
      init_done_reg <= 1'b0;
      init_row_reg <= {ROW_W{1'b0}};
    end else if (init_active_reg) begin
      init_row_reg <= init_row_reg + 1'b1;
      if (init_row_reg == LAST_ROW) begin
        init_active_reg <= 1'b0;
      end
    end else begin
      init_done_reg <= 1'b1;
    end
  end

  assign init_done = init_done_reg;

  // Write stage
  reg wr_valid_reg;
  reg wr_tag_reg;
  reg [`BLL_LINE_W-1:0] wr_line_reg;
  wire [SET_W-1:0] wr_set_reg = wr_line_reg[SET_W-1:0];
  reg [ENTRY_ROW_W-1:0] wr_entries_reg;
  reg [RRPV_ROW_W-1:0] wr_rrpv_row_reg;
  wire [TAG_ROW_W-1:0] wr_tag_row;

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_valid_reg <= 1'b0;
    end else begin
      wr_valid_reg <= row_write;
    end
  end

  always @(posedge clk) begin
    wr_tag_reg <= row_tag;
    wr_line_reg <= row_line;
    wr_entries_reg <= row_entries;
    wr_rrpv_row_reg <= row_rrpv;
  end

  assign wr_valid = wr_valid_reg;
  assign wr_tag = wr_tag_reg;
  assign wr_line = wr_line_reg;
  assign wr_rrpv = wr_rrpv_row_reg;

  genvar way;
  generate
    for (way = 0; way < WAYS; way = way + 1) begin : g_encode
      assign wr_tag_row[way*CODE_W+:ENTRY_W] = wr_entries_reg[way*ENTRY_W+:ENTRY_W];

      bll_secded_enc #(
          .DATA_W(ENTRY_W)
      ) u_enc (
          .data (wr_entries_reg[way*ENTRY_W+:ENTRY_W]),
          .check(wr_tag_row[way*CODE_W+ENTRY_W+:ECC_W])
      );
    end
  endgenerate

  // Write queue and port of each bank
  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      wire lookup_here = lookup_valid && (lookup_set[1:0] == bank);
      wire push_here = wr_valid_reg && (wr_set_reg[1:0] == bank);
      wire write_go;
      wire [ROW_W-1:0] write_row;
      wire [TAG_ROW_W-1:0] write_tag_row;
      wire [RRPV_ROW_W-1:0] write_rrpv_row;

      bll_tagpipe_wq #(
          .SET_W(SET_W),
          .TAG_ROW_W(TAG_ROW_W),
          .RRPV_ROW_W(RRPV_ROW_W)
      ) u_write_queue (
          .clk(clk),
          .rst_n(rst_n),
          .push_valid(push_here),
          .push_tag(wr_tag_reg),
          .push_set(wr_set_reg),
          .push_tag_row(wr_tag_row),
          .push_rrpv_row(wr_rrpv_row_reg),
          .needed(slot_needed[bank*WQ_DEPTH+:WQ_DEPTH]),
          .lookup_busy(lookup_here),
          .force_write(wq_force[bank]),
          .write_go(write_go),
          .write_row(write_row),
          .write_tag_row(write_tag_row),
          .write_rrpv_row(write_rrpv_row),
          .slot_valid(slot_valid_all[bank*WQ_DEPTH+:WQ_DEPTH]),
          .slot_tag(slot_tag_all[bank*WQ_DEPTH+:WQ_DEPTH]),
          .slot_set(slot_set_all[bank*WQ_DEPTH*SET_W+:WQ_DEPTH*SET_W]),
          .slot_rrpv_row(slot_rrpv_all[bank*WQ_DEPTH*RRPV_ROW_W+:WQ_DEPTH*RRPV_ROW_W]),
          .count(wq_count_all[bank*3+:3])
      );

      // Bank port, registered at T0
      reg en_reg;
      reg we_reg;
      reg clear_reg;
      reg [ROW_W-1:0] addr_reg;

      // The init walk clears one row a cycle in every bank
      always @(posedge clk) begin
        if (!rst_n) begin
          en_reg <= 1'b0;
          we_reg <= 1'b0;
          clear_reg <= 1'b0;
        end else begin
          en_reg <= init_active_reg || write_go || lookup_here;
          we_reg <= init_active_reg || write_go;
          clear_reg <= init_active_reg;
        end
      end

      always @(posedge clk) begin
        addr_reg <= init_active_reg ? init_row_reg : (write_go ? write_row : lookup_set[SET_W-1:2]);
      end

      assign ram_en[bank] = en_reg;
      assign ram_we[bank] = we_reg;
      assign ram_addr[bank*ROW_W+:ROW_W] = addr_reg;
      assign ram_tag_wdata[bank*TAG_ROW_W+:TAG_ROW_W] = clear_reg ? {TAG_ROW_W{1'b0}} : write_tag_row;
      assign ram_rrpv_wdata[bank*RRPV_ROW_W+:RRPV_ROW_W] =
          clear_reg ? {RRPV_ROW_W{1'b0}} : write_rrpv_row;
    end
  endgenerate

endmodule
