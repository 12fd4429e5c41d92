// Handshake and occupancy checks for bll_fifo
module bll_fifo_sva #(
    parameter DEPTH   = 4,
    parameter WIDTH   = 8,
    parameter COUNT_W = 3
) (
    input clk,
    input rst_n,
    input s_valid,
    input s_ready,
    input m_valid,
    input m_ready,
    input [WIDTH-1:0] m_data,
    input [COUNT_W-1:0] count
);

  wire push = s_valid && s_ready;
  wire pop = m_valid && m_ready;
  wire stalled = m_valid && !m_ready;
  reg [COUNT_W-1:0] count_model_reg;

  always @(posedge clk) begin
    count_model_reg <= count + push - pop;
  end

  // Occupancy
  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) 32'(count) <= DEPTH);

  a_no_push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) push |-> (32'(count) < DEPTH));

  a_no_pop_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) pop |-> (count > 0));

  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) $past(rst_n) |-> count == count_model_reg);

  a_valid_matches_count :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) m_valid == (count != 0));

  a_ready_matches_count :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) s_ready == (32'(count) != DEPTH));

  // Output held until taken
  a_output_stable :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) stalled |=> m_valid && $stable(m_data));

endmodule

bind bll_fifo bll_fifo_sva #(
    .DEPTH  (DEPTH),
    .WIDTH  (WIDTH),
    .COUNT_W(COUNT_W)
) u_bll_fifo_sva (
    .clk    (clk),
    .rst_n  (rst_n),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .m_data (m_data),
    .count  (count)
);
