`include "bll_defs.vh"

// Controller update engine. It steps through the round epoch by epoch and
// writes each position's GUARANTEE and CEILING words and GO over the
// configuration bus once the register block grants it. A GO is known to be
// applied at the next cfg_apply and rejected when commit_pending falls
// without one.
module bll_pctl_update (
    input wire clk,
    input wire rst_n,

    input wire         enable,
    input wire         load,
    input wire         stop,
    input wire         epoch_boundary,
    input wire [  3:0] tenants,
    input wire [ 39:0] tenant_partid,
    input wire [ 39:0] guarantee,
    input wire [319:0] round_alloc,
    input wire [  3:0] round_m,
    input wire [  3:0] round_n,

    output wire                       upd_req,
    input  wire                       upd_grant,
    output wire                       upd_wr_valid,
    output wire [`BLL_APB_ADDR_W-1:0] upd_wr_addr,
    output wire [               31:0] upd_wr_data,
    output wire                       upd_go,
    input  wire                       commit_pending,
    input  wire                       cfg_apply,

    output wire [3:0] position,
    output wire       rejected
);

  localparam [4:0] Full = 5'd16;

  // Schedule copy, kept until the next decision's schedule is loaded
  reg [3:0] tenants_reg;
  reg [4:0] partid_reg[0:7];
  reg [4:0] guarantee_reg[0:7];
  reg [4:0] alloc_reg[0:7][0:7];
  reg [3:0] round_m_reg;
  reg [3:0] round_n_reg;

  reg running_reg;
  reg counting_reg;
  reg [3:0] position_reg;
  reg load_pending_reg;
  reg want_reg;
  reg want_first_reg;
  reg [3:0] want_position_reg;
  reg evaluate_reg;
  reg flight_reg;
  reg flight_first_reg;
  reg [3:0] flight_position_reg;
  reg [4:0] word_reg;
  reg await_reg;
  reg await_first_reg;
  reg await_seen_reg;
  reg last_valid_reg;
  reg [4:0] last_guarantee_reg[0:7];
  reg [4:0] last_ceiling_reg[0:7];
  reg rejected_reg;

  // Words of a position: a partition holds a, a sharing epoch g and full
  function automatic [9:0] position_words;
    input [3:0] position_index;
    input [2:0] tenant;
    begin
      if (position_index < round_m_reg) begin
        position_words = {
          alloc_reg[position_index[2:0]][tenant], alloc_reg[position_index[2:0]][tenant]
        };
      end else begin
        position_words = {guarantee_reg[tenant], Full};
      end
    end
  endfunction

  // Next position and whether its words repeat the last update
  wire [3:0] next_position = (position_reg + 4'd1 >= round_n_reg) ? 4'd0 : position_reg + 4'd1;
  reg next_repeats;
  reg [9:0] compare_words;
  integer tenant;
  always @(*) begin
    next_repeats = last_valid_reg;
    for (tenant = 0; tenant < 8; tenant = tenant + 1) begin
      compare_words = position_words(next_position, tenant[2:0]);
      if ({1'b0, tenant[2:0]} < tenants_reg &&
          (compare_words != {last_guarantee_reg[tenant], last_ceiling_reg[tenant]})) begin
        next_repeats = 1'b0;
      end
    end
  end

  // Word being sent
  wire go_now = flight_reg && (word_reg == {tenants_reg, 1'b0});
  wire [2:0] word_tenant = word_reg[3:1];
  wire [9:0] flight_words = position_words(flight_position_reg, word_tenant);
  wire [4:0] word_sixteenths = word_reg[0] ? flight_words[4:0] : flight_words[9:5];
  wire start_flight = want_reg && running_reg && !flight_reg && upd_grant;

  integer position_index;
  always @(posedge clk) begin
    if (!rst_n) begin
      running_reg <= 1'b0;
      counting_reg <= 1'b0;
      position_reg <= 4'd0;
      load_pending_reg <= 1'b0;
      want_reg <= 1'b0;
      want_first_reg <= 1'b0;
      want_position_reg <= 4'd0;
      evaluate_reg <= 1'b0;
      flight_reg <= 1'b0;
      flight_first_reg <= 1'b0;
      flight_position_reg <= 4'd0;
      word_reg <= 5'd0;
      await_reg <= 1'b0;
      await_first_reg <= 1'b0;
      await_seen_reg <= 1'b0;
      last_valid_reg <= 1'b0;
      rejected_reg <= 1'b0;
      tenants_reg <= 4'd0;
      round_m_reg <= 4'd0;
      round_n_reg <= 4'd1;
    end else begin
      rejected_reg <= 1'b0;
      evaluate_reg <= 1'b0;

      // position at each boundary, then the next update in the cycle after
      if (epoch_boundary && running_reg && counting_reg) begin
        position_reg <= next_position;
        evaluate_reg <= 1'b1;
        if (!want_first_reg) begin
          want_reg <= 1'b0;
        end
      end
      if (evaluate_reg && running_reg && counting_reg && !next_repeats) begin
        want_reg <= 1'b1;
        want_first_reg <= 1'b0;
        want_position_reg <= next_position;
      end

      // words, then GO
      if (start_flight) begin
        flight_reg <= 1'b1;
        flight_first_reg <= want_first_reg;
        flight_position_reg <= want_position_reg;
        word_reg <= 5'd0;
        want_reg <= 1'b0;
        want_first_reg <= 1'b0;
      end else if (go_now) begin
        flight_reg <= 1'b0;
        await_reg <= 1'b1;
        await_seen_reg <= 1'b0;
        await_first_reg <= flight_first_reg;
        last_valid_reg <= 1'b1;
        for (tenant = 0; tenant < 8; tenant = tenant + 1) begin
          {last_guarantee_reg[tenant], last_ceiling_reg[tenant]} <=
              position_words(flight_position_reg, tenant[2:0]);
        end
      end else if (flight_reg) begin
        word_reg <= word_reg + 5'd1;
      end

      // outcome of the last GO
      if (await_reg && !go_now) begin
        await_seen_reg <= 1'b1;
        if (await_seen_reg && !commit_pending) begin
          await_reg <= 1'b0;
          if (cfg_apply) begin
            if (await_first_reg && running_reg) begin
              counting_reg <= 1'b1;
              position_reg <= 4'd0;
              evaluate_reg <= 1'b1;
            end
          end else begin
            rejected_reg <= 1'b1;
            running_reg <= 1'b0;
            want_reg <= 1'b0;
          end
        end
      end

      // a new schedule, or a stop
      if (load || (load_pending_reg && !flight_reg)) begin
        if (flight_reg) begin
          load_pending_reg <= 1'b1;
        end else begin
          load_pending_reg <= 1'b0;
          running_reg <= 1'b1;
          counting_reg <= 1'b0;
          position_reg <= 4'd0;
          want_reg <= 1'b1;
          want_first_reg <= 1'b1;
          want_position_reg <= 4'd0;
          evaluate_reg <= 1'b0;
          tenants_reg <= tenants;
          round_m_reg <= round_m;
          round_n_reg <= round_n;
        end
      end
      if (stop || !enable) begin
        running_reg <= 1'b0;
        counting_reg <= 1'b0;
        want_reg <= 1'b0;
        want_first_reg <= 1'b0;
        load_pending_reg <= 1'b0;
        position_reg <= 4'd0;
      end
    end
  end

  // Schedule data, copied with the load
  always @(posedge clk) begin
    if ((load || load_pending_reg) && !flight_reg) begin
      for (tenant = 0; tenant < 8; tenant = tenant + 1) begin
        partid_reg[tenant] <= tenant_partid[tenant*5+:5];
        guarantee_reg[tenant] <= guarantee[tenant*5+:5];
        for (position_index = 0; position_index < 8; position_index = position_index + 1) begin
          alloc_reg[position_index][tenant] <= round_alloc[(position_index*8+tenant)*5+:5];
        end
      end
    end
  end

  assign upd_req = (want_reg && running_reg && !flight_reg) || (flight_reg && !go_now);
  assign upd_wr_valid = flight_reg && !go_now;
  assign upd_wr_addr = 20'h01000 + {10'd0, partid_reg[word_tenant], 5'd0} +
      {17'd0, word_reg[0], 2'd0};
  assign upd_wr_data = {13'd0, word_sixteenths, 14'd0};
  assign upd_go = go_now;
  assign position = position_reg;
  assign rejected = rejected_reg;

endmodule
