// Round-robin merge of the banks' result queues into one registered output
module bll_data_merge #(
    parameter integer N     = 4,
    parameter integer WIDTH = 8
) (
    input wire clk,
    input wire rst_n,

    input  wire [      N-1:0] s_valid,
    output wire [      N-1:0] s_ready,
    input  wire [N*WIDTH-1:0] s_data,

    output wire             m_valid,
    input  wire             m_ready,
    output wire [WIDTH-1:0] m_data
);

  localparam integer INDEX_W = (N > 1) ? $clog2(N) : 1;

  reg out_valid_reg;
  reg [WIDTH-1:0] out_data_reg;

  wire [N-1:0] grant;
  wire [INDEX_W-1:0] grant_index;
  wire load = (!out_valid_reg || m_ready) && (s_valid != {N{1'b0}});

  bll_rr_arb #(
      .N(N)
  ) u_arb (
      .clk(clk),
      .rst_n(rst_n),
      .request(s_valid),
      .advance(load),
      .grant(grant),
      .grant_index(grant_index)
  );

  assign s_ready = grant & {N{load}};
  assign m_valid = out_valid_reg;
  assign m_data  = out_data_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg <= 1'b0;
    end else if (load) begin
      out_valid_reg <= 1'b1;
    end else if (m_ready) begin
      out_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (load) begin
      out_data_reg <= s_data[grant_index*WIDTH+:WIDTH];
    end
  end

endmodule
