// PARTID level of the ingress issue. Six registered counts per PARTID say how
// its waiting entries wait, and a PARTID may be named when a count is non-zero
// and the level that count waits for is present. A named PARTID in which the
// entry level found nothing stays dormant until something that can let one of
// its entries go has happened, so it is not named for nothing again.
module bll_ingress_partids #(
    parameter integer PARTID_W    = 5,
    parameter integer NUM_PARTIDS = 1 << PARTID_W,
    parameter integer NUM_WAKES   = 7
) (
    input wire clk,
    input wire rst_n,

    // count events
    input wire                read_ready_valid,
    input wire [PARTID_W-1:0] read_ready_partid,
    input wire                write_ready_valid,
    input wire [PARTID_W-1:0] write_ready_partid,
    input wire                park_valid,
    input wire [PARTID_W-1:0] park_partid,
    input wire [         5:0] park_class,
    input wire                picked_valid,
    input wire [PARTID_W-1:0] picked_partid,
    input wire [         5:0] picked_class,

    // requests between their pick and their registered answer
    input wire                pick_valid,
    input wire                fast_valid,
    input wire [PARTID_W-1:0] fast_partid,
    input wire                answer_valid,
    input wire [PARTID_W-1:0] answer_partid,

    // events that end a dormant spell
    input wire [         NUM_WAKES-1:0] wake_valid,
    input wire [NUM_WAKES*PARTID_W-1:0] wake_partid,
    input wire                          line_wake,
    input wire                          throttle_end,

    // resource levels
    input wire [  NUM_PARTIDS-1:0] mshr_alloc_ok,
    input wire [  NUM_PARTIDS-1:0] mshr_wait_ok,
    input wire [NUM_PARTIDS*3-1:0] mshr_alloc_avail,
    input wire                     mshr_fq_ok,
    input wire                     mshr_wbb_ok,

    // named PARTID
    input  wire                name_open,
    input  wire                name_empty,
    output wire                named_valid,
    output wire [PARTID_W-1:0] named_partid,
    output wire                named_credit,
    output wire                named_held,

    // PARTID of the read at the AR skid head
    input  wire [PARTID_W-1:0] head_partid,
    output wire                head_held,
    output wire                head_quiet
);

  // Count classes, in the order of park_class and pick_class
  localparam integer ClassReady = 0;
  localparam integer ClassMshr = 1;
  localparam integer ClassFill = 2;
  localparam integer ClassWbb = 3;
  localparam integer ClassLine = 4;
  localparam integer ClassOrder = 5;
  localparam integer NumClasses = 6;
  localparam integer CountW = 8;
  localparam integer FlightW = 5;
  localparam [FlightW:0] WideOne = 1;
  localparam [FlightW:0] WideTwo = 2;

  integer part;
  integer class_index;
  integer wake;

  reg [CountW-1:0] count_reg[0:NumClasses*NUM_PARTIDS-1];
  reg [FlightW-1:0] flight_reg[0:NUM_PARTIDS-1];
  reg [NUM_PARTIDS-1:0] dormant_reg;
  reg fq_ok_old_reg;
  reg wbb_ok_old_reg;
  reg named_valid_reg;
  reg [PARTID_W-1:0] named_partid_reg;

  // Counts. A pick leaves its count one cycle late, from the pick register,
  // because the class of the picked entry is known only at the end of the
  // entry round-robin. A count is therefore never below its entries.
  always @(posedge clk) begin
    for (part = 0; part < NUM_PARTIDS; part = part + 1) begin
      for (class_index = 0; class_index < NumClasses; class_index = class_index + 1) begin
        if (!rst_n) begin
          count_reg[class_index*NUM_PARTIDS+part] <= {CountW{1'b0}};
        end else begin
          count_reg[class_index*NUM_PARTIDS+part] <= count_reg[class_index*NUM_PARTIDS+part] +
              {{(CountW - 1) {1'b0}},
               read_ready_valid && (class_index == ClassReady) &&
               (read_ready_partid == part[PARTID_W-1:0])} +
              {{(CountW - 1) {1'b0}},
               write_ready_valid && (class_index == ClassReady) &&
               (write_ready_partid == part[PARTID_W-1:0])} +
              {{(CountW - 1) {1'b0}},
               park_valid && park_class[class_index] && (park_partid == part[PARTID_W-1:0])} -
              {{(CountW - 1) {1'b0}},
               picked_valid && picked_class[class_index] &&
               (picked_partid == part[PARTID_W-1:0])};
        end
      end
    end
  end

  // Requests in flight
  reg [NUM_PARTIDS-1:0] flight_up_one;
  reg [NUM_PARTIDS-1:0] flight_up_two;
  reg [NUM_PARTIDS-1:0] flight_down;
  always @(*) begin
    for (part = 0; part < NUM_PARTIDS; part = part + 1) begin
      flight_up_one[part] = (pick_valid && (named_partid_reg == part[PARTID_W-1:0])) !=
          (fast_valid && (fast_partid == part[PARTID_W-1:0]));
      flight_up_two[part] = pick_valid && (named_partid_reg == part[PARTID_W-1:0]) &&
          fast_valid && (fast_partid == part[PARTID_W-1:0]);
      flight_down[part] = answer_valid && (answer_partid == part[PARTID_W-1:0]);
    end
  end

  always @(posedge clk) begin
    for (part = 0; part < NUM_PARTIDS; part = part + 1) begin
      if (!rst_n) begin
        flight_reg[part] <= {FlightW{1'b0}};
      end else begin
        flight_reg[part] <= flight_reg[part] + {{(FlightW - 1) {1'b0}}, flight_up_one[part]} +
            {{(FlightW - 2) {1'b0}}, flight_up_two[part], 1'b0} -
            {{(FlightW - 1) {1'b0}}, flight_down[part]};
      end
    end
  end

  // MSHR credit, registered. A PARTID has it while it may take an MSHR or
  // wait for one. The four compares are made against this cycle's count plus
  // each possible change, and the picks and answers, which come late, only
  // choose among them.
  reg [NUM_PARTIDS-1:0] credit_reg;
  reg [NUM_PARTIDS-1:0] credit_next;
  reg [FlightW:0] flight_wide;
  reg [FlightW:0] avail_wide;
  reg below_less;
  reg below_same;
  reg below_one;
  reg below_two;
  wire [NUM_PARTIDS-1:0] mshr_may = mshr_alloc_ok | mshr_wait_ok;
  always @(*) begin
    for (part = 0; part < NUM_PARTIDS; part = part + 1) begin
      flight_wide = {1'b0, flight_reg[part]};
      avail_wide  = {{(FlightW - 2) {1'b0}}, mshr_alloc_avail[part*3+:3]};
      below_less  = (flight_wide < avail_wide + WideOne);
      below_same  = (flight_wide < avail_wide);
      below_one   = (flight_wide + WideOne < avail_wide);
      below_two   = (flight_wide + WideTwo < avail_wide);
      case ({
        flight_up_two[part], flight_up_one[part], flight_down[part]
      })
        3'b001:  credit_next[part] = mshr_may[part] && below_less;
        3'b010:  credit_next[part] = mshr_may[part] && below_one;
        3'b101:  credit_next[part] = mshr_may[part] && below_one;
        3'b100:  credit_next[part] = mshr_may[part] && below_two;
        default: credit_next[part] = mshr_may[part] && below_same;
      endcase
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      credit_reg <= {NUM_PARTIDS{1'b0}};
    end else begin
      credit_reg <= credit_next;
    end
  end

  // Levels per PARTID
  reg [NUM_PARTIDS-1:0] waits_ready;
  reg [NUM_PARTIDS-1:0] waits_mshr;
  reg [NUM_PARTIDS-1:0] waits_fill;
  reg [NUM_PARTIDS-1:0] waits_wbb;
  reg [NUM_PARTIDS-1:0] waits_line;
  reg [NUM_PARTIDS-1:0] waits_order;
  reg [NUM_PARTIDS-1:0] held;
  reg [NUM_PARTIDS-1:0] quiet;
  reg [NUM_PARTIDS-1:0] eligible;

  always @(*) begin
    for (part = 0; part < NUM_PARTIDS; part = part + 1) begin
      waits_ready[part] = (count_reg[ClassReady*NUM_PARTIDS+part] != {CountW{1'b0}});
      waits_mshr[part] = (count_reg[ClassMshr*NUM_PARTIDS+part] != {CountW{1'b0}});
      waits_fill[part] = (count_reg[ClassFill*NUM_PARTIDS+part] != {CountW{1'b0}});
      waits_wbb[part] = (count_reg[ClassWbb*NUM_PARTIDS+part] != {CountW{1'b0}});
      waits_line[part] = (count_reg[ClassLine*NUM_PARTIDS+part] != {CountW{1'b0}});
      waits_order[part] = (count_reg[ClassOrder*NUM_PARTIDS+part] != {CountW{1'b0}});
      held[part] = waits_mshr[part] && !credit_reg[part];
      quiet[part] = !(waits_ready[part] || waits_mshr[part] || waits_fill[part] ||
                      waits_wbb[part] || waits_line[part] || waits_order[part]);
      eligible[part] = !dormant_reg[part] && ((waits_ready[part] && !held[part]) ||
          (waits_mshr[part] && credit_reg[part]) || (waits_fill[part] && mshr_fq_ok) ||
          (waits_wbb[part] && mshr_wbb_ok) || waits_line[part] || waits_order[part]);
    end
  end

  // Dormant PARTIDs. A wake in the cycle of the empty naming wins, so no
  // change is ever missed. A credit rise wakes from the register's input, so
  // the spell ends in the cycle the credit shows.
  reg [NUM_PARTIDS-1:0] woken;
  always @(*) begin
    woken = credit_next & ~credit_reg;
    for (part = 0; part < NUM_PARTIDS; part = part + 1) begin
      for (wake = 0; wake < NUM_WAKES; wake = wake + 1) begin
        if (wake_valid[wake] && (wake_partid[wake*PARTID_W+:PARTID_W] == part[PARTID_W-1:0])) begin
          woken[part] = 1'b1;
        end
      end
      if ((mshr_fq_ok && !fq_ok_old_reg && waits_fill[part]) ||
          (mshr_wbb_ok && !wbb_ok_old_reg && waits_wbb[part]) ||
          (line_wake && waits_line[part]) || (throttle_end && waits_ready[part])) begin
        woken[part] = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    for (part = 0; part < NUM_PARTIDS; part = part + 1) begin
      if (!rst_n) begin
        dormant_reg[part] <= 1'b0;
      end else if (woken[part]) begin
        dormant_reg[part] <= 1'b0;
      end else if (name_empty && (named_partid_reg == part[PARTID_W-1:0])) begin
        dormant_reg[part] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      fq_ok_old_reg  <= 1'b0;
      wbb_ok_old_reg <= 1'b0;
    end else begin
      fq_ok_old_reg  <= mshr_fq_ok;
      wbb_ok_old_reg <= mshr_wbb_ok;
    end
  end

  // PARTID round-robin into the named register
  // Only the index of the grant is used.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [NUM_PARTIDS-1:0] name_grant;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [PARTID_W-1:0] name_index;
  wire any_eligible = |eligible;

  bll_rr_arb #(
      .N(NUM_PARTIDS)
  ) u_partid_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (eligible),
      .advance    (name_open),
      .grant      (name_grant),
      .grant_index(name_index)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      named_valid_reg  <= 1'b0;
      named_partid_reg <= {PARTID_W{1'b0}};
    end else if (name_open) begin
      named_valid_reg  <= any_eligible;
      named_partid_reg <= name_index;
    end
  end

  assign named_valid  = named_valid_reg;
  assign named_partid = named_partid_reg;
  assign named_credit = credit_reg[named_partid_reg];
  assign named_held   = held[named_partid_reg];
  assign head_held    = held[head_partid];
  assign head_quiet   = quiet[head_partid];

endmodule
