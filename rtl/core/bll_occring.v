`include "bll_defs.vh"

// Occupancy ring stop of one slice. It keeps the slice's exact line count per
// PARTID and a view per PARTID that is our own count plus the last counts the
// other slices sent round the ring. Our own message is always on the ring, and
// each time it comes back we send the PARTID whose count has moved furthest
// from what we last sent, with what we last sent as its base, so a receiver
// adds count less base to its view. The quota flags for the tagpipe are formed
// from the views, with the slack kept against every count of ours that another
// stop may still be using.
module bll_occring #(
    parameter integer NUM_SLICES  = 8,
    parameter integer PARTID_W    = 5,
    parameter integer NUM_PARTIDS = 1 << PARTID_W
) (
    input wire clk,
    input wire rst_n,
    input wire [2:0] slice_id,

    // count changes decided at T4
    input wire                occ_inc_valid,
    input wire [PARTID_W-1:0] occ_inc_partid,
    input wire                occ_dec_valid,
    input wire [PARTID_W-1:0] occ_dec_partid,

    // active configuration
    input wire                      cfg_apply,
    input wire [NUM_PARTIDS*19-1:0] act_guarantee,
    input wire [NUM_PARTIDS*19-1:0] act_ceiling,

    // ring
    input  wire                ring_in_valid,
    input  wire [         2:0] ring_in_origin,
    input  wire [PARTID_W-1:0] ring_in_partid,
    input  wire [        15:0] ring_in_count,
    input  wire [        15:0] ring_in_base,
    output wire                ring_out_valid,
    output wire [         2:0] ring_out_origin,
    output wire [PARTID_W-1:0] ring_out_partid,
    output wire [        15:0] ring_out_count,
    output wire [        15:0] ring_out_base,

    // quota flags to the tagpipe
    output wire [NUM_PARTIDS-1:0] q_at_ceiling,
    output wire [NUM_PARTIDS-1:0] q_over_ceiling,
    output wire [NUM_PARTIDS-1:0] q_over_guarantee,
    output wire [NUM_PARTIDS-1:0] q_alloc_blocked,
    output wire [NUM_PARTIDS-1:0] q_evict_blocked,
    output wire [NUM_PARTIDS-1:0] q_above_ceiling,

    // levels for the counter slots
    output wire [NUM_PARTIDS*16-1:0] occupancy,
    output wire [NUM_PARTIDS*19-1:0] view
);

  localparam integer DiffW = 5;
  localparam integer Slack = `BLL_RING_SLACK;
  localparam integer MarginLines = Slack * (NUM_SLICES - 1);

  // The flags reach T4 two decisions late, so each one assumes the worst of
  // those two: 2 lines on the view, and 3 on the slack with the decision made.
  localparam integer SlackLimit = Slack - 2;
  localparam integer GuaranteeLimit = MarginLines + 3;
  localparam [15:0] SlackFloor = SlackLimit[15:0];
  localparam [19:0] AtCeilingRoom = 20'd2;

  // Waived slack of the holder, and the extra room after an apply
  localparam integer WaivedSlack = 32;
  localparam integer WaiveMargin = 3 * MarginLines + NUM_SLICES * (2 * NUM_SLICES + 6);
  localparam integer FarRoomValue = WaiveMargin + 2;
  localparam integer WindowRoomValue = 3 * MarginLines + 2;
  localparam integer ApplyWindowValue = 2 * NUM_SLICES + 8;
  localparam [16:0] RiseStep = 17'd2;
  localparam [16:0] BlockStep = SlackLimit[16:0];
  localparam integer WaivedLimit = WaivedSlack - 2;
  localparam [16:0] WaivedStep = WaivedLimit[16:0];
  localparam [19:0] FarRoom = FarRoomValue[19:0];
  localparam [19:0] WindowRoom = WindowRoomValue[19:0];
  localparam [4:0] ApplyWindow = ApplyWindowValue[4:0];
  localparam [DiffW-1:0] OverrideLimit = Slack[DiffW-1:0];
  localparam [19:0] OverRoom = 20'd3;
  localparam [19:0] GuaranteeRoom = GuaranteeLimit[19:0];

  // Ring input
  wire own_return = ring_in_valid && (ring_in_origin == slice_id);
  wire passing = ring_in_valid && !own_return;

  // Per-PARTID state as flat buses for the muxes below
  wire [NUM_PARTIDS*16-1:0] count_flat;
  wire [NUM_PARTIDS*16-1:0] ack_flat;
  wire [NUM_PARTIDS*DiffW-1:0] diff_flat;
  wire [PARTID_W-1:0] best_partid;

  // Change of another stop's count. Its base is the count it last sent for
  // the PARTID, which every stop took in with its previous message.
  reg update_valid_reg;
  reg [PARTID_W-1:0] update_partid_reg;
  reg [18:0] delta_reg;
  reg [18:0] delta_up_reg;
  reg [18:0] delta_down_reg;

  wire [18:0] incoming = {3'd0, ring_in_count};
  wire [18:0] outgoing = {3'd0, ring_in_base};

  always @(posedge clk) begin
    if (!rst_n) begin
      update_valid_reg <= 1'b0;
      update_partid_reg <= {PARTID_W{1'b0}};
      delta_reg <= 19'd0;
      delta_up_reg <= 19'd0;
      delta_down_reg <= 19'd0;
    end else begin
      update_valid_reg <= passing;
      update_partid_reg <= ring_in_partid;
      delta_reg <= incoming - outgoing;
      delta_up_reg <= incoming + 19'd1 - outgoing;
      delta_down_reg <= incoming - 19'd1 - outgoing;
    end
  end

  // The ring changes one PARTID a cycle, so its sums are formed once. The
  // deltas are two's complement, so the sums wrap correctly.
  wire [18:0] ring_view = view[update_partid_reg*19+:19];
  wire [18:0] ring_none = ring_view + delta_reg;
  wire [18:0] ring_grow = ring_view + delta_up_reg;
  wire [18:0] ring_shrink = ring_view + delta_down_reg;

  // Own message: forward the others, replace ours when it returns
  reg out_valid_reg;
  reg [2:0] out_origin_reg;
  reg [PARTID_W-1:0] out_partid_reg;
  reg [15:0] out_count_reg;
  reg [15:0] out_base_reg;
  reg [PARTID_W-1:0] flight_partid_reg;
  reg [15:0] flight_count_reg;
  reg override_valid_reg;
  reg [PARTID_W-1:0] override_partid_reg;
  wire [PARTID_W-1:0] send_partid = override_valid_reg ? override_partid_reg : best_partid;
  wire [15:0] send_count = count_flat[send_partid*16+:16];
  // What we last sent for the PARTID. The acknowledged count is written only
  // at the end of this cycle, so a PARTID coming back now takes the returning
  // count.
  wire [15:0] send_ack = (send_partid == ring_in_partid) ? ring_in_count :
      ack_flat[send_partid*16+:16];

  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg <= 1'b1;
      out_origin_reg <= slice_id;
      out_partid_reg <= {PARTID_W{1'b0}};
      out_count_reg <= 16'd0;
      out_base_reg <= 16'd0;
      flight_partid_reg <= {PARTID_W{1'b0}};
      flight_count_reg <= 16'd0;
    end else if (own_return) begin
      out_valid_reg <= 1'b1;
      out_origin_reg <= slice_id;
      out_partid_reg <= send_partid;
      out_count_reg <= send_count;
      out_base_reg <= send_ack;
      flight_partid_reg <= send_partid;
      flight_count_reg <= send_count;
    end else begin
      out_valid_reg  <= ring_in_valid;
      out_origin_reg <= ring_in_origin;
      out_partid_reg <= ring_in_partid;
      out_count_reg  <= ring_in_count;
      out_base_reg   <= ring_in_base;
    end
  end

  assign ring_out_valid  = out_valid_reg;
  assign ring_out_origin = out_origin_reg;
  assign ring_out_partid = out_partid_reg;
  assign ring_out_count  = out_count_reg;
  assign ring_out_base   = out_base_reg;

  // Slack references follow a send or return one cycle later
  reg event_valid_reg;
  reg [PARTID_W-1:0] event_return_partid_reg;
  reg [15:0] event_return_count_reg;
  reg [PARTID_W-1:0] event_send_partid_reg;
  reg [15:0] event_send_count_reg;
  reg [15:0] event_send_ack_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      event_valid_reg <= 1'b0;
      event_return_partid_reg <= {PARTID_W{1'b0}};
      event_return_count_reg <= 16'd0;
      event_send_partid_reg <= {PARTID_W{1'b0}};
      event_send_count_reg <= 16'd0;
      event_send_ack_reg <= 16'd0;
    end else begin
      event_valid_reg <= own_return;
      event_return_partid_reg <= ring_in_partid;
      event_return_count_reg <= ring_in_count;
      event_send_partid_reg <= send_partid;
      event_send_count_reg <= send_count;
      event_send_ack_reg <= send_ack;
    end
  end

  wire send_above = event_send_count_reg > event_send_ack_reg;
  wire [15:0] send_low = send_above ? event_send_ack_reg : event_send_count_reg;
  wire [15:0] send_high = send_above ? event_send_count_reg : event_send_ack_reg;

  // Apply window, while flags from the old thresholds can still reach T4
  reg apply_one_reg;
  reg apply_two_reg;
  wire apply_window = cfg_apply || apply_one_reg || apply_two_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      apply_one_reg <= 1'b0;
      apply_two_reg <= 1'b0;
    end else begin
      apply_one_reg <= cfg_apply;
      apply_two_reg <= apply_one_reg;
    end
  end

  // Growth that old far below flags allowed is unseen for a while after an
  // apply, so the at ceiling test keeps extra room until it is published.
  reg [4:0] window_count_reg;
  wire window_open = window_count_reg != 5'd0;

  always @(posedge clk) begin
    if (!rst_n) begin
      window_count_reg <= 5'd0;
    end else if (cfg_apply) begin
      window_count_reg <= ApplyWindow;
    end else if (window_open) begin
      window_count_reg <= window_count_reg - 5'd1;
    end
  end

  // Upward tests of every PARTID for the waiver holder
  wire [NUM_PARTIDS-1:0] rising_flat;
  wire [NUM_PARTIDS-1:0] far_flat;
  reg [PARTID_W-1:0] holder_reg;

  genvar part;
  generate
    for (part = 0; part < NUM_PARTIDS; part = part + 1) begin : g_part
      localparam [PARTID_W-1:0] PartId = part;

      // Exact count and view, an install and an eviction of one PARTID cancel
      reg [15:0] count_reg;
      reg [18:0] view_reg;
      wire up = occ_inc_valid && (occ_inc_partid == PartId);
      wire down = occ_dec_valid && (occ_dec_partid == PartId);
      wire grow = up && !down;
      wire shrink = down && !up;
      wire hold = !grow && !shrink;
      wire ring_hit = update_valid_reg && (update_partid_reg == PartId);
      wire [18:0] view_none = ring_hit ? ring_none : view_reg;
      wire [18:0] view_grow = ring_hit ? ring_grow : view_reg + 19'd1;
      wire [18:0] view_shrink = ring_hit ? ring_shrink : view_reg - 19'd1;
      wire [15:0] count_up = count_reg + 16'd1;
      wire [15:0] count_down = count_reg - 16'd1;

      // The T4 count changes arrive late in the cycle, so they pick between
      // finished sums with AND-OR terms. A mux here lets opt_share fold the
      // sums into one adder behind the pick.
      wire [18:0] view_next = ({19{grow}} & view_grow) | ({19{shrink}} & view_shrink) |
          ({19{hold}} & view_none);
      wire [15:0] count_next = ({16{grow}} & count_up) | ({16{shrink}} & count_down) |
          ({16{hold}} & count_reg);

      always @(posedge clk) begin
        if (!rst_n) begin
          count_reg <= 16'd0;
          view_reg  <= 19'd0;
        end else begin
          count_reg <= count_next;
          view_reg  <= view_next;
        end
      end

      // Acknowledged count and slack references
      reg [15:0] ack_reg;
      reg [15:0] low_ref_reg;
      reg [15:0] down_limit_reg;
      reg down_armed_reg;
      wire event_send = event_valid_reg && (event_send_partid_reg == PartId);
      wire event_return = event_valid_reg && (event_return_partid_reg == PartId);

      always @(posedge clk) begin
        if (!rst_n) begin
          ack_reg <= 16'd0;
          low_ref_reg <= 16'd0;
          down_limit_reg <= 16'd0;
          down_armed_reg <= 1'b0;
        end else begin
          if (own_return && (ring_in_partid == PartId)) begin
            ack_reg <= ring_in_count;
          end
          if (event_send) begin
            low_ref_reg    <= send_low;
            down_limit_reg <= send_high - SlackFloor;
            down_armed_reg <= send_high >= SlackFloor;
          end else if (event_return) begin
            low_ref_reg    <= event_return_count_reg;
            down_limit_reg <= event_return_count_reg - SlackFloor;
            down_armed_reg <= event_return_count_reg >= SlackFloor;
          end
        end
      end

      // Difference from what we last sent, saturated
      wire [15:0] published = (flight_partid_reg == PartId) ? flight_count_reg : ack_reg;
      wire [16:0] rise = {1'b0, count_reg} - {1'b0, published};
      wire [15:0] fall = published - count_reg;
      wire [15:0] magnitude = rise[16] ? fall : rise[15:0];
      assign diff_flat[part*DiffW+:DiffW] = (|magnitude[15:DiffW]) ? {DiffW{1'b1}} :
          magnitude[DiffW-1:0];

      // Thresholds, one cycle behind the active values
      wire [18:0] ceiling = act_ceiling[part*19+:19];
      wire [18:0] guarantee = act_guarantee[part*19+:19];
      wire [19:0] ceiling_room = window_open ? WindowRoom : AtCeilingRoom;
      reg  [19:0] at_ceiling_limit_reg;
      reg  [19:0] over_ceiling_limit_reg;
      reg  [19:0] over_guarantee_limit_reg;
      reg  [19:0] far_limit_reg;
      reg         far_possible_reg;

      // A ceiling below the room saturates: always at ceiling, never far below
      always @(posedge clk) begin
        if (!rst_n) begin
          at_ceiling_limit_reg <= 20'hFFFFF;
          over_ceiling_limit_reg <= 20'hFFFFF;
          over_guarantee_limit_reg <= 20'hFFFFF;
          far_limit_reg <= 20'd0;
          far_possible_reg <= 1'b0;
        end else begin
          at_ceiling_limit_reg <= ({1'b0, ceiling} >= ceiling_room) ?
              {1'b0, ceiling} - ceiling_room : 20'd0;
          over_ceiling_limit_reg <= {1'b0, ceiling} + OverRoom;
          over_guarantee_limit_reg <= {1'b0, guarantee} + GuaranteeRoom;
          far_limit_reg <= {1'b0, ceiling} - FarRoom;
          far_possible_reg <= {1'b0, ceiling} >= FarRoom;
        end
      end

      // Flags
      reg at_ceiling_reg;
      reg over_ceiling_reg;
      reg over_guarantee_reg;
      reg alloc_blocked_reg;
      reg rising_reg;
      reg waived_blocked_reg;
      reg far_reg;
      reg evict_blocked_reg;
      wire [19:0] view_wide = {1'b0, view_reg};
      wire over_guarantee = view_wide >= over_guarantee_limit_reg;
      wire [16:0] above = {1'b0, count_reg} - {1'b0, low_ref_reg};
      wire above_valid = !above[16];

      always @(posedge clk) begin
        if (!rst_n) begin
          at_ceiling_reg <= 1'b0;
          over_ceiling_reg <= 1'b0;
          over_guarantee_reg <= 1'b0;
          alloc_blocked_reg <= 1'b0;
          rising_reg <= 1'b0;
          waived_blocked_reg <= 1'b0;
          far_reg <= 1'b0;
          evict_blocked_reg <= 1'b0;
        end else begin
          at_ceiling_reg <= view_wide >= at_ceiling_limit_reg;
          over_ceiling_reg <= over_guarantee && (view_wide >= over_ceiling_limit_reg);
          over_guarantee_reg <= over_guarantee;
          alloc_blocked_reg <= above_valid && (above >= BlockStep);
          rising_reg <= above_valid && (above >= RiseStep);
          waived_blocked_reg <= above_valid && (above >= WaivedStep);
          far_reg <= far_possible_reg && (view_wide <= far_limit_reg);
          evict_blocked_reg <= down_armed_reg && (count_reg <= down_limit_reg);
        end
      end

      assign q_at_ceiling[part] = at_ceiling_reg;
      assign q_over_ceiling[part] = over_ceiling_reg && !apply_window;
      assign q_over_guarantee[part] = over_guarantee_reg && !apply_window;
      assign q_alloc_blocked[part] = (holder_reg == PartId && far_reg) ? waived_blocked_reg :
          alloc_blocked_reg;
      assign rising_flat[part] = rising_reg;
      assign far_flat[part] = far_reg;
      assign q_evict_blocked[part] = evict_blocked_reg;

      assign count_flat[part*16+:16] = count_reg;
      assign ack_flat[part*16+:16] = ack_reg;
      assign occupancy[part*16+:16] = count_reg;
      assign view[part*19+:19] = view_reg;

      // Forced reclaim trigger, view strictly above the ceiling
      reg [18:0] reclaim_limit_reg;
      reg above_ceiling_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          reclaim_limit_reg <= 19'h7FFFF;
          above_ceiling_reg <= 1'b0;
        end else begin
          reclaim_limit_reg <= ceiling;
          above_ceiling_reg <= view_reg > reclaim_limit_reg;
        end
      end

      assign q_above_ceiling[part] = above_ceiling_reg;
    end
  endgenerate

  // Waiver holder: it lets go only without unpublished growth, to the lowest
  // rising PARTID far below its ceiling
  reg [PARTID_W-1:0] holder_next;
  wire [NUM_PARTIDS-1:0] holder_onehot = {{(NUM_PARTIDS - 1) {1'b0}}, 1'b1} << holder_reg;
  wire [NUM_PARTIDS-1:0] takers = rising_flat & far_flat & ~holder_onehot;
  wire holder_rising = rising_flat[holder_reg];

  integer candidate;
  always @(*) begin
    holder_next = holder_reg;
    if (!holder_rising) begin
      for (candidate = NUM_PARTIDS - 1; candidate >= 0; candidate = candidate - 1) begin
        if (takers[candidate]) begin
          holder_next = candidate[PARTID_W-1:0];
        end
      end
    end
  end

  wire [DiffW-1:0] holder_diff = diff_flat[holder_reg*DiffW+:DiffW];

  always @(posedge clk) begin
    if (!rst_n) begin
      holder_reg <= {PARTID_W{1'b0}};
      override_valid_reg <= 1'b0;
      override_partid_reg <= {PARTID_W{1'b0}};
    end else begin
      holder_reg <= holder_next;
      override_valid_reg <= holder_diff > OverrideLimit;
      override_partid_reg <= holder_reg;
    end
  end

  bll_occring_pick #(
      .PARTID_W(PARTID_W),
      .DIFF_W  (DiffW)
  ) u_pick (
      .clk(clk),
      .rst_n(rst_n),
      .diff(diff_flat),
      .best_partid(best_partid)
  );

endmodule
