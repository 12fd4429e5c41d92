`include "bll_defs.vh"

// Data array of a slice in four banks, one per value of set[1:0]. Each bank
// runs its own operations in arrival order. The unit shares the outputs
// between the banks: hit lines go out whole in beat order, victim rows and
// line-buffer reads are granted to one bank for a whole line at a time, and
// results and log entries are merged round-robin.
module bll_data #(
    parameter integer SET_W      = 11,
    parameter integer DATA_W     = 256,
    parameter integer PARTID_W   = 5,
    parameter integer BEATS      = `BLL_LINE_BITS / DATA_W,
    parameter integer BEAT_W     = (BEATS > 2) ? 2 : 1,
    parameter integer WORDS_BEAT = DATA_W / 64
) (
    input wire clk,
    input wire rst_n,

    // T4 operations from the tagpipe
    output wire [     `BLL_BANKS-1:0] dt_bank_afull,
    input  wire                       dop_valid,
    input  wire [     `BLL_DOP_W-1:0] dop_op,
    input  wire [          SET_W-1:0] dop_set,
    input  wire [     `BLL_WAY_W-1:0] dop_way,
    input  wire [    `BLL_LINE_W-1:0] dop_line,
    input  wire [       PARTID_W-1:0] dop_partid,
    input  wire [  `BLL_HANDLE_W-1:0] dop_handle,
    input  wire [`BLL_LINE_BYTES-1:0] dop_mask,
    input  wire [ `BLL_LINE_BITS-1:0] dop_wdata,
    input  wire                       dop_clean,
    input  wire [  `BLL_LB_IDX_W-1:0] dop_lb,
    input  wire [ `BLL_WBB_IDX_W-1:0] dop_wbb,
    input  wire                       dop_victim_dirty,
    input  wire [    `BLL_LINE_W-1:0] dop_victim_line,
    input  wire [       PARTID_W-1:0] dop_victim_partid,

    // hit data and write completions to the ingress
    output wire                     dt_rd_valid,
    output wire [`BLL_HANDLE_W-1:0] dt_rd_handle,
    output wire [       BEAT_W-1:0] dt_rd_beat,
    output wire [       DATA_W-1:0] dt_rd_data,
    output wire                     dt_rd_err,
    output wire                     dt_wdone_valid,
    output wire [`BLL_HANDLE_W-1:0] dt_wdone_handle,
    output wire                     dt_wdone_err,

    // check results and internal operations to the tagpipe
    output wire                     dt_rmw_valid,
    output wire [        SET_W-1:0] dt_rmw_set,
    output wire [   `BLL_WAY_W-1:0] dt_rmw_way,
    output wire                     dt_rmw_bad,
    output wire                     dt_iop_valid,
    input  wire                     dt_iop_ready,
    output wire [   `BLL_IOP_W-1:0] dt_iop_op,
    output wire [  `BLL_LINE_W-1:0] dt_iop_line,
    output wire [   `BLL_WAY_W-1:0] dt_iop_way,
    output wire [`BLL_HANDLE_W-1:0] dt_iop_handle,
    output wire                     dt_iop_write,

    // fill data from the line buffers
    output wire                     lb_rd_valid,
    output wire [`BLL_LB_IDX_W-1:0] lb_rd_lb,
    output wire [       BEAT_W-1:0] lb_rd_beat,
    input  wire [       DATA_W-1:0] lb_rd_data,
    output wire                     dt_fill_done_valid,
    output wire [`BLL_LB_IDX_W-1:0] dt_fill_done_lb,

    // victim data to the writeback buffer
    output wire                      wbb_wr_valid,
    output wire [`BLL_WBB_IDX_W-1:0] wbb_wr_idx,
    output wire [        BEAT_W-1:0] wbb_wr_beat,
    output wire [        DATA_W-1:0] wbb_wr_data,
    output wire [    WORDS_BEAT-1:0] wbb_wr_poison,
    output wire                      wbb_wr_last,

    // error log
    output wire                   err_valid,
    output wire [ `BLL_ERR_W-1:0] err_type,
    output wire [`BLL_LINE_W-1:0] err_line,
    output wire [   PARTID_W-1:0] err_partid,
    output wire [ `BLL_WAY_W-1:0] err_way,
    output wire [            7:0] err_syndrome
);

  localparam integer ROW_W = SET_W - `BLL_BANK_W + `BLL_WAY_W + BEAT_W;
  localparam integer ROWS = 1 << ROW_W;
  localparam integer CODE_W = WORDS_BEAT * `BLL_WORD_CODE_W;
  localparam integer BANKS = `BLL_BANKS;
  localparam integer ERR_W = `BLL_ERR_W + `BLL_LINE_W + PARTID_W + `BLL_WAY_W + 8;
  localparam integer IOP_W = 1 + `BLL_LINE_W + `BLL_WAY_W + `BLL_HANDLE_W;
  localparam integer WRES_W = 4 + `BLL_HANDLE_W + SET_W + `BLL_WAY_W;
  localparam integer LAST_BEAT_VALUE = BEATS - 1;
  localparam [BEAT_W-1:0] LAST_BEAT = LAST_BEAT_VALUE[BEAT_W-1:0];

  wire [BANKS-1:0] bank_victim_request;
  wire [BANKS-1:0] bank_victim_grant;
  wire [BANKS-1:0] bank_victim_busy;
  wire [BANKS-1:0] bank_victim_valid;
  wire [BANKS*`BLL_WBB_IDX_W-1:0] bank_victim_wbb;
  wire [BANKS*BEAT_W-1:0] bank_victim_beat;
  wire [BANKS*DATA_W-1:0] bank_victim_data;
  wire [BANKS*WORDS_BEAT-1:0] bank_victim_poison;
  wire [BANKS-1:0] bank_victim_last;

  wire [BANKS-1:0] bank_lb_request;
  wire [BANKS-1:0] bank_lb_grant;
  wire [BANKS-1:0] bank_lb_busy;
  wire [BANKS-1:0] bank_lb_rd_valid;
  wire [BANKS*`BLL_LB_IDX_W-1:0] bank_lb_rd_lb;
  wire [BANKS*BEAT_W-1:0] bank_lb_rd_beat;

  wire [BANKS-1:0] bank_ret_valid;
  wire [BANKS*`BLL_HANDLE_W-1:0] bank_ret_handle;
  wire [BANKS-1:0] bank_ret_err;
  wire [BANKS*`BLL_LINE_BITS-1:0] bank_ret_line;
  wire [BANKS-1:0] bank_ret_done;

  wire [BANKS-1:0] bank_err_valid;
  wire [BANKS-1:0] bank_err_ready;
  wire [BANKS*ERR_W-1:0] bank_err_data;
  wire [BANKS-1:0] bank_iop_valid;
  wire [BANKS-1:0] bank_iop_ready;
  wire [BANKS*IOP_W-1:0] bank_iop_data;
  wire [BANKS-1:0] bank_wres_valid;
  wire [BANKS-1:0] bank_wres_ready;
  wire [BANKS*WRES_W-1:0] bank_wres_data;
  wire [BANKS-1:0] bank_fill_done_valid;
  wire [BANKS-1:0] bank_fill_done_ready;
  wire [BANKS*`BLL_LB_IDX_W-1:0] bank_fill_done_lb;

  wire victim_busy_any = |bank_victim_busy;
  wire lb_busy_any = |bank_lb_busy;

  // Banks
  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      wire ram_en;
      wire ram_we;
      wire [ROW_W-1:0] ram_addr;
      wire [CODE_W-1:0] ram_wdata;
      wire [CODE_W-1:0] ram_rdata;
      wire op_in_bank = (dop_set[`BLL_BANK_W-1:0] == bank);
      wire op_valid = dop_valid && op_in_bank;

      // The way and op come late from the T4 victim choice and steer every
      // bank's queue choice. Each bank gets its own copy, gated by the bank
      // bits from the T4 register, so one driver does not carry all four
      // banks' loads. The bank reads them only under op_valid.
      wire [`BLL_DOP_W-1:0] op_op = dop_op & {`BLL_DOP_W{op_in_bank}};
      wire [`BLL_WAY_W-1:0] op_way = dop_way & {`BLL_WAY_W{op_in_bank}};

      bll_ram_sp #(
          .DEPTH(ROWS),
          .WIDTH(CODE_W)
      ) u_ram (
          .clk(clk),
          .en(ram_en),
          .we(ram_we),
          .addr(ram_addr),
          .wdata(ram_wdata),
          .rdata(ram_rdata)
      );

      bll_data_bank #(
          .SET_W(SET_W),
          .DATA_W(DATA_W),
          .PARTID_W(PARTID_W),
          .BEATS(BEATS),
          .BEAT_W(BEAT_W),
          .WORDS_BEAT(WORDS_BEAT)
      ) u_bank (
          .clk(clk),
          .rst_n(rst_n),
          .afull(dt_bank_afull[bank]),
          .op_valid(op_valid),
          .op_op(op_op),
          .op_set(dop_set),
          .op_way(op_way),
          .op_line(dop_line),
          .op_partid(dop_partid),
          .op_handle(dop_handle),
          .op_mask(dop_mask),
          .op_wdata(dop_wdata),
          .op_clean(dop_clean),
          .op_lb(dop_lb),
          .op_wbb(dop_wbb),
          .op_victim_dirty(dop_victim_dirty),
          .op_victim_line(dop_victim_line),
          .op_victim_partid(dop_victim_partid),
          .ram_en(ram_en),
          .ram_we(ram_we),
          .ram_addr(ram_addr),
          .ram_wdata(ram_wdata),
          .ram_rdata(ram_rdata),
          .victim_request(bank_victim_request[bank]),
          .victim_grant(bank_victim_grant[bank]),
          .victim_busy(bank_victim_busy[bank]),
          .victim_busy_any(victim_busy_any),
          .victim_valid(bank_victim_valid[bank]),
          .victim_wbb(bank_victim_wbb[bank*`BLL_WBB_IDX_W+:`BLL_WBB_IDX_W]),
          .victim_beat(bank_victim_beat[bank*BEAT_W+:BEAT_W]),
          .victim_data(bank_victim_data[bank*DATA_W+:DATA_W]),
          .victim_poison(bank_victim_poison[bank*WORDS_BEAT+:WORDS_BEAT]),
          .victim_last(bank_victim_last[bank]),
          .lb_request(bank_lb_request[bank]),
          .lb_grant(bank_lb_grant[bank]),
          .lb_busy(bank_lb_busy[bank]),
          .lb_busy_any(lb_busy_any),
          .lb_rd_valid(bank_lb_rd_valid[bank]),
          .lb_rd_lb(bank_lb_rd_lb[bank*`BLL_LB_IDX_W+:`BLL_LB_IDX_W]),
          .lb_rd_beat(bank_lb_rd_beat[bank*BEAT_W+:BEAT_W]),
          .lb_rd_data(lb_rd_data),
          .ret_valid(bank_ret_valid[bank]),
          .ret_handle(bank_ret_handle[bank*`BLL_HANDLE_W+:`BLL_HANDLE_W]),
          .ret_err(bank_ret_err[bank]),
          .ret_line(bank_ret_line[bank*`BLL_LINE_BITS+:`BLL_LINE_BITS]),
          .ret_done(bank_ret_done[bank]),
          .err_valid(bank_err_valid[bank]),
          .err_ready(bank_err_ready[bank]),
          .err_data(bank_err_data[bank*ERR_W+:ERR_W]),
          .iop_valid(bank_iop_valid[bank]),
          .iop_ready(bank_iop_ready[bank]),
          .iop_data(bank_iop_data[bank*IOP_W+:IOP_W]),
          .wres_valid(bank_wres_valid[bank]),
          .wres_ready(bank_wres_ready[bank]),
          .wres_data(bank_wres_data[bank*WRES_W+:WRES_W]),
          .fill_done_valid(bank_fill_done_valid[bank]),
          .fill_done_ready(bank_fill_done_ready[bank]),
          .fill_done_lb(bank_fill_done_lb[bank*`BLL_LB_IDX_W+:`BLL_LB_IDX_W])
      );
    end
  endgenerate

  // Victim and line-buffer grants, one bank for a whole line. The banks use
  // the one-hot grants, so the indices stay unread.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`BLL_BANK_W-1:0] victim_grant_index;
  wire [`BLL_BANK_W-1:0] lb_grant_index;
  /* verilator lint_on UNUSEDSIGNAL */

  bll_rr_arb #(
      .N(BANKS)
  ) u_victim_arb (
      .clk(clk),
      .rst_n(rst_n),
      .request(bank_victim_request),
      .advance(|bank_victim_request),
      .grant(bank_victim_grant),
      .grant_index(victim_grant_index)
  );

  bll_rr_arb #(
      .N(BANKS)
  ) u_lb_arb (
      .clk(clk),
      .rst_n(rst_n),
      .request(bank_lb_request),
      .advance(|bank_lb_request),
      .grant(bank_lb_grant),
      .grant_index(lb_grant_index)
  );

  // Only the granted bank drives these, so they are OR-ed
  reg lb_valid_any;
  reg [`BLL_LB_IDX_W-1:0] lb_index_any;
  reg [BEAT_W-1:0] lb_beat_any;
  reg victim_valid_any;
  reg [`BLL_WBB_IDX_W-1:0] victim_wbb_any;
  reg [BEAT_W-1:0] victim_beat_any;
  reg [DATA_W-1:0] victim_data_any;
  reg [WORDS_BEAT-1:0] victim_poison_any;
  reg victim_last_any;
  integer source;

  always @(*) begin
    lb_valid_any = 1'b0;
    lb_index_any = {`BLL_LB_IDX_W{1'b0}};
    lb_beat_any = {BEAT_W{1'b0}};
    victim_valid_any = 1'b0;
    victim_wbb_any = {`BLL_WBB_IDX_W{1'b0}};
    victim_beat_any = {BEAT_W{1'b0}};
    victim_data_any = {DATA_W{1'b0}};
    victim_poison_any = {WORDS_BEAT{1'b0}};
    victim_last_any = 1'b0;
    for (source = 0; source < BANKS; source = source + 1) begin
      if (bank_lb_rd_valid[source]) begin
        lb_valid_any = 1'b1;
        lb_index_any = lb_index_any | bank_lb_rd_lb[source*`BLL_LB_IDX_W+:`BLL_LB_IDX_W];
        lb_beat_any  = lb_beat_any | bank_lb_rd_beat[source*BEAT_W+:BEAT_W];
      end
      if (bank_victim_valid[source]) begin
        victim_valid_any = 1'b1;
        victim_wbb_any = victim_wbb_any | bank_victim_wbb[source*`BLL_WBB_IDX_W+:`BLL_WBB_IDX_W];
        victim_beat_any = victim_beat_any | bank_victim_beat[source*BEAT_W+:BEAT_W];
        victim_data_any = victim_data_any | bank_victim_data[source*DATA_W+:DATA_W];
        victim_poison_any = victim_poison_any | bank_victim_poison[source*WORDS_BEAT+:WORDS_BEAT];
        victim_last_any = victim_last_any | bank_victim_last[source];
      end
    end
  end

  assign lb_rd_valid = lb_valid_any;
  assign lb_rd_lb = lb_index_any;
  assign lb_rd_beat = lb_beat_any;

  // Victim rows to the writeback buffer
  reg wbb_valid_reg;
  reg [`BLL_WBB_IDX_W-1:0] wbb_idx_reg;
  reg [BEAT_W-1:0] wbb_beat_reg;
  reg [DATA_W-1:0] wbb_data_reg;
  reg [WORDS_BEAT-1:0] wbb_poison_reg;
  reg wbb_last_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      wbb_valid_reg <= 1'b0;
    end else begin
      wbb_valid_reg <= victim_valid_any;
    end
  end

  always @(posedge clk) begin
    if (victim_valid_any) begin
      wbb_idx_reg <= victim_wbb_any;
      wbb_beat_reg <= victim_beat_any;
      wbb_data_reg <= victim_data_any;
      wbb_poison_reg <= victim_poison_any;
      wbb_last_reg <= victim_last_any;
    end
  end

  assign wbb_wr_valid = wbb_valid_reg;
  assign wbb_wr_idx = wbb_idx_reg;
  assign wbb_wr_beat = wbb_beat_reg;
  assign wbb_wr_data = wbb_data_reg;
  assign wbb_wr_poison = wbb_poison_reg;
  assign wbb_wr_last = wbb_last_reg;

  // Hit lines, all beats back to back from one bank
  reg rd_busy_reg;
  reg [`BLL_BANK_W-1:0] rd_bank_reg;
  reg [BEAT_W-1:0] rd_beat_reg;

  // The stream follows the grant index, so the one-hot grant stays unread
  /* verilator lint_off UNUSEDSIGNAL */
  wire [BANKS-1:0] ret_grant;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [`BLL_BANK_W-1:0] ret_grant_index;
  wire ret_start = !rd_busy_reg && (bank_ret_valid != {BANKS{1'b0}});
  wire [`BLL_BANK_W-1:0] rd_bank = rd_busy_reg ? rd_bank_reg : ret_grant_index;
  wire [BEAT_W-1:0] rd_beat = rd_busy_reg ? rd_beat_reg : {BEAT_W{1'b0}};
  wire rd_finish = rd_busy_reg && (rd_beat_reg == LAST_BEAT);
  wire [`BLL_LINE_BITS-1:0] rd_line = bank_ret_line[rd_bank*`BLL_LINE_BITS+:`BLL_LINE_BITS];

  bll_rr_arb #(
      .N(BANKS)
  ) u_ret_arb (
      .clk(clk),
      .rst_n(rst_n),
      .request(bank_ret_valid),
      .advance(ret_start),
      .grant(ret_grant),
      .grant_index(ret_grant_index)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_busy_reg <= 1'b0;
      rd_bank_reg <= {`BLL_BANK_W{1'b0}};
      rd_beat_reg <= {BEAT_W{1'b0}};
    end else if (ret_start) begin
      rd_busy_reg <= 1'b1;
      rd_bank_reg <= ret_grant_index;
      rd_beat_reg <= {{(BEAT_W - 1) {1'b0}}, 1'b1};
    end else if (rd_busy_reg) begin
      rd_busy_reg <= !rd_finish;
      rd_beat_reg <= rd_beat_reg + 1'b1;
    end
  end

  assign dt_rd_valid = ret_start || rd_busy_reg;
  assign dt_rd_handle = bank_ret_handle[rd_bank*`BLL_HANDLE_W+:`BLL_HANDLE_W];
  assign dt_rd_beat = rd_beat;
  assign dt_rd_data = rd_line[rd_beat*DATA_W+:DATA_W];
  assign dt_rd_err = bank_ret_err[rd_bank];
  assign bank_ret_done = {{(BANKS - 1) {1'b0}}, rd_finish} << rd_bank_reg;

  // Log entries
  wire err_out_valid;
  wire [ERR_W-1:0] err_out;

  bll_data_merge #(
      .N(BANKS),
      .WIDTH(ERR_W)
  ) u_err_merge (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(bank_err_valid),
      .s_ready(bank_err_ready),
      .s_data(bank_err_data),
      .m_valid(err_out_valid),
      .m_ready(1'b1),
      .m_data(err_out)
  );

  assign err_valid = err_out_valid;
  assign {err_type, err_line, err_partid, err_way, err_syndrome} = err_out;

  // ECC_INVAL and scrub invalidations
  wire [IOP_W-1:0] iop_out;

  bll_data_merge #(
      .N(BANKS),
      .WIDTH(IOP_W)
  ) u_iop_merge (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(bank_iop_valid),
      .s_ready(bank_iop_ready),
      .s_data(bank_iop_data),
      .m_valid(dt_iop_valid),
      .m_ready(dt_iop_ready),
      .m_data(iop_out)
  );

  wire iop_scrub;

  assign {iop_scrub, dt_iop_line, dt_iop_way, dt_iop_handle} = iop_out;
  assign dt_iop_op = iop_scrub ? `BLL_IOP_SCRUB : `BLL_IOP_ECC_INVAL;
  assign dt_iop_write = 1'b0;

  // Write results
  wire wres_out_valid;
  wire [WRES_W-1:0] wres_out;
  wire wres_rmw;
  wire wres_bad;
  wire wres_done;
  wire wres_err;

  bll_data_merge #(
      .N(BANKS),
      .WIDTH(WRES_W)
  ) u_wres_merge (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(bank_wres_valid),
      .s_ready(bank_wres_ready),
      .s_data(bank_wres_data),
      .m_valid(wres_out_valid),
      .m_ready(1'b1),
      .m_data(wres_out)
  );

  assign {wres_rmw, wres_bad, wres_done, wres_err, dt_wdone_handle, dt_rmw_set, dt_rmw_way} =
      wres_out;
  assign dt_rmw_valid = wres_out_valid && wres_rmw;
  assign dt_rmw_bad = wres_bad;
  assign dt_wdone_valid = wres_out_valid && wres_done;
  assign dt_wdone_err = wres_err;

  // Fill completions
  bll_data_merge #(
      .N(BANKS),
      .WIDTH(`BLL_LB_IDX_W)
  ) u_fill_done_merge (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(bank_fill_done_valid),
      .s_ready(bank_fill_done_ready),
      .s_data(bank_fill_done_lb),
      .m_valid(dt_fill_done_valid),
      .m_ready(1'b1),
      .m_data(dt_fill_done_lb)
  );

endmodule
