// Clock gate wrapper

module hnl_clock_gate (
    input  logic i_clk,
    input  logic i_enable,
    input  logic i_test_enable,
    output logic o_clk
);

`ifdef HNL_ASIC_MACROS
  ICGx1_ASAP7_75t_R u_icg (
      .CLK (i_clk),
      .ENA (i_enable),
      .SE  (i_test_enable),
      .GCLK(o_clk)
  );
`else
  logic enable_latched;

  // Latch the enable while the clock is low so the gated clock cannot glitch
  always_latch begin
    if (!i_clk) begin
      enable_latched = i_enable || i_test_enable;
    end
  end

  assign o_clk = i_clk && enable_latched;
`endif

endmodule
