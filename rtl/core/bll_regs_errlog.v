`include "bll_defs.vh"

// Error log of the register block. Each slice hands over one entry at a time
// into its own holding register, a round-robin moves the held entries into the
// log FIFO, and software pops the head through ERR_LOG_POP.
module bll_regs_errlog #(
    parameter integer NUM_SLICES = 8,
    parameter integer PARTID_W   = 5
) (
    input wire clk,
    input wire rst_n,

    // entries from every slice
    input  wire [            NUM_SLICES-1:0] err_lost,
    input  wire [            NUM_SLICES-1:0] err_valid,
    output wire [            NUM_SLICES-1:0] err_ready,
    input  wire [ NUM_SLICES*`BLL_ERR_W-1:0] err_type,
    input  wire [NUM_SLICES*`BLL_LINE_W-1:0] err_line,
    input  wire [   NUM_SLICES*PARTID_W-1:0] err_partid,
    input  wire [ NUM_SLICES*`BLL_WAY_W-1:0] err_way,
    input  wire [          NUM_SLICES*8-1:0] err_syndrome,

    // log head and events
    input  wire                   pop,
    output wire                   head_valid,
    output wire [ `BLL_ERR_W-1:0] head_type,
    output wire [            2:0] head_slice,
    output wire [            4:0] head_partid,
    output wire [ `BLL_WAY_W-1:0] head_way,
    output wire [            7:0] head_syndrome,
    output wire [`BLL_LINE_W-1:0] head_line,
    output wire [            4:0] count,
    output wire                   logged,
    output wire                   dropped
);

  localparam integer IndexW = (NUM_SLICES > 1) ? $clog2(NUM_SLICES) : 1;
  localparam integer LogW = `BLL_ERR_W + 3 + 5 + `BLL_WAY_W + 8 + `BLL_LINE_W;
  localparam integer EntryW = `BLL_ERR_W + 5 + `BLL_WAY_W + 8 + `BLL_LINE_W;

  // The entries are registered so that err_ready depends on flops only and no
  // path runs from err_valid back to err_ready through the arbiter.
  reg [NUM_SLICES-1:0] held_valid_reg;
  reg [NUM_SLICES*EntryW-1:0] held_entry_reg;
  wire [NUM_SLICES-1:0] grant;
  wire [IndexW-1:0] grant_index;

  bll_rr_arb #(
      .N(NUM_SLICES)
  ) u_log_arb (
      .clk(clk),
      .rst_n(rst_n),
      .request(held_valid_reg),
      .advance(|held_valid_reg),
      .grant(grant),
      .grant_index(grant_index)
  );

  // A full log drops the entry and keeps the slices moving
  assign err_ready = ~held_valid_reg | grant;

  wire [NUM_SLICES*EntryW-1:0] err_entry;
  genvar err_slice;
  generate
    for (err_slice = 0; err_slice < NUM_SLICES; err_slice = err_slice + 1) begin : g_err_entry
      wire [4:0] slice_partid = {{(5 - PARTID_W) {1'b0}}, err_partid[err_slice*PARTID_W+:PARTID_W]};
      assign err_entry[err_slice*EntryW+:EntryW] = {
        err_type[err_slice*`BLL_ERR_W+:`BLL_ERR_W],
        slice_partid,
        err_way[err_slice*`BLL_WAY_W+:`BLL_WAY_W],
        err_syndrome[err_slice*8+:8],
        err_line[err_slice*`BLL_LINE_W+:`BLL_LINE_W]
      };
    end
  endgenerate

  integer held_index;
  always @(posedge clk) begin
    for (held_index = 0; held_index < NUM_SLICES; held_index = held_index + 1) begin
      if (err_valid[held_index] && err_ready[held_index]) begin
        held_entry_reg[held_index*EntryW+:EntryW] <= err_entry[held_index*EntryW+:EntryW];
      end
    end
    if (!rst_n) begin
      held_valid_reg <= {NUM_SLICES{1'b0}};
    end else begin
      held_valid_reg <= (held_valid_reg & ~grant) | (err_valid & err_ready);
    end
  end

  // Log FIFO
  wire log_in_valid = |held_valid_reg;
  wire log_in_ready;
  wire [LogW-1:0] log_in_data;
  wire log_out_valid;
  wire [LogW-1:0] log_out_data;
  wire [EntryW-1:0] grant_entry = held_entry_reg[grant_index*EntryW+:EntryW];
  wire [2:0] grant_slice = {{(3 - IndexW) {1'b0}}, grant_index};
  assign log_in_data = {
    grant_entry[EntryW-1-:`BLL_ERR_W], grant_slice, grant_entry[EntryW-1-`BLL_ERR_W:0]
  };

  bll_fifo #(
      .DEPTH(`BLL_ERRLOG_DEPTH),
      .WIDTH(LogW)
  ) u_log (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(log_in_valid),
      .s_ready(log_in_ready),
      .s_data(log_in_data),
      .m_valid(log_out_valid),
      .m_ready(pop),
      .m_data(log_out_data),
      .count(count)
  );

  assign head_valid = log_out_valid;
  assign {head_type, head_slice, head_partid, head_way, head_syndrome, head_line} =
      log_out_valid ? log_out_data : {LogW{1'b0}};
  assign logged = log_in_valid && log_in_ready;
  assign dropped = (log_in_valid && !log_in_ready) || (|err_lost);

endmodule
