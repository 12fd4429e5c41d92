// Handshake checks for bll_skid
module bll_skid_sva #(
    parameter WIDTH = 8
) (
    input clk,
    input rst_n,
    input s_valid,
    input s_ready,
    input [WIDTH-1:0] s_data,
    input m_valid,
    input m_ready,
    input [WIDTH-1:0] m_data,
    input main_valid_reg,
    input skid_valid_reg
);

  wire waiting = s_valid && !s_ready;
  wire stalled = m_valid && !m_ready;

  // Upstream keeps its beat until taken
  a_input_held :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) waiting |=> s_valid && $stable(s_data));

  // Output keeps its beat until taken
  a_output_held :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) stalled |=> m_valid && $stable(m_data));

  // Skid entry only fills behind a full output entry
  a_skid_behind_main :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) skid_valid_reg |-> main_valid_reg);

  a_not_ready_when_skid_full :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) skid_valid_reg |-> !s_ready);

  // Ready stays low for the first cycle out of reset
  a_ready_when_skid_empty :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) $past(rst_n) && !skid_valid_reg |-> s_ready);

endmodule

bind bll_skid bll_skid_sva #(
    .WIDTH(WIDTH)
) u_bll_skid_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_valid       (s_valid),
    .s_ready       (s_ready),
    .s_data        (s_data),
    .m_valid       (m_valid),
    .m_ready       (m_ready),
    .m_data        (m_data),
    .main_valid_reg(main_valid_reg),
    .skid_valid_reg(skid_valid_reg)
);
