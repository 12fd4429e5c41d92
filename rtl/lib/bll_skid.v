// Two-entry skid buffer that cuts the ready path at full throughput.
// s_ready is a flop, so a beat that arrives while the output stalls lands in
// the skid entry and is moved to the output entry on the next free cycle.
module bll_skid #(
    parameter WIDTH = 8
) (
    input clk,
    input rst_n,
    input s_valid,
    output s_ready,
    input [WIDTH-1:0] s_data,
    output m_valid,
    input m_ready,
    output [WIDTH-1:0] m_data
);

  reg main_valid_reg;
  reg [WIDTH-1:0] main_data_reg;
  reg skid_valid_reg;
  reg [WIDTH-1:0] skid_data_reg;
  reg s_ready_reg;

  reg main_valid_next;
  reg [WIDTH-1:0] main_data_next;
  reg skid_valid_next;
  reg [WIDTH-1:0] skid_data_next;

  wire push = s_valid && s_ready_reg;
  wire main_free = !main_valid_reg || m_ready;

  assign s_ready = s_ready_reg;
  assign m_valid = main_valid_reg;
  assign m_data  = main_data_reg;

  // Entry update
  always @(*) begin
    main_valid_next = main_valid_reg;
    main_data_next  = main_data_reg;
    skid_valid_next = skid_valid_reg;
    skid_data_next  = skid_data_reg;
    if (main_free) begin
      if (skid_valid_reg) begin
        main_valid_next = 1'b1;
        main_data_next  = skid_data_reg;
        skid_valid_next = 1'b0;
      end else begin
        main_valid_next = push;
        main_data_next  = s_data;
      end
    end else if (push) begin
      skid_valid_next = 1'b1;
      skid_data_next  = s_data;
    end
  end

  // Ready stays low through reset and one cycle beyond, so no beat is taken
  // while the buffer is in reset.
  always @(posedge clk) begin
    if (!rst_n) begin
      main_valid_reg <= 1'b0;
      skid_valid_reg <= 1'b0;
      s_ready_reg <= 1'b0;
    end else begin
      main_valid_reg <= main_valid_next;
      skid_valid_reg <= skid_valid_next;
      s_ready_reg <= !skid_valid_next;
    end
  end

  // Data entries
  always @(posedge clk) begin
    main_data_reg <= main_data_next;
    skid_data_reg <= skid_data_next;
  end

endmodule
