// Handshake checks for bll_data_merge
module bll_data_merge_sva #(
    parameter integer N     = 4,
    parameter integer WIDTH = 8
) (
    input wire clk,
    input wire rst_n,
    input wire [N-1:0] s_valid,
    input wire [N-1:0] s_ready,
    input wire m_valid,
    input wire m_ready,
    input wire [WIDTH-1:0] m_data
);

  // Checks start after time zero. The simulator's random start state can
  // show a clock edge there with rst_n high, before any reset was applied.
  wire checking = rst_n && ($time != 0);

  a_take_one :
  assert property (@(posedge clk) disable iff (!checking) $onehot0(s_ready));

  a_take_offered :
  assert property (@(posedge clk) disable iff (!checking) (s_ready & ~s_valid) == '0);

  a_output_held :
  assert property (@(posedge clk) disable iff (!checking) m_valid && !m_ready |=> m_valid && $stable(
      m_data
  ));

  a_no_idle_input :
  assert property (@(posedge clk) disable iff (!checking)
      (s_valid != '0) && (!m_valid || m_ready) |-> (s_ready != '0));

endmodule

bind bll_data_merge bll_data_merge_sva #(
    .N    (N),
    .WIDTH(WIDTH)
) u_bll_data_merge_sva (
    .clk    (clk),
    .rst_n  (rst_n),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .m_data (m_data)
);
