// Outbound credit checker

module shn_trk_out_checker
  import shn_pkg::*;
#(
    localparam int unsigned RSP_CREDIT_W = $clog2(RSP_OUT_CREDITS + 1),
    localparam int unsigned DAT_CREDIT_W = $clog2(DAT_OUT_CREDITS + 1)
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic [RSP_CREDIT_W-1:0] rsp_credits,
    input logic [DAT_CREDIT_W-1:0] dat_credits
);

  // Hold no more credits than the initial count
  a_rsp_credits_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    rsp_credits <= RSP_CREDIT_W'(RSP_OUT_CREDITS))
  else $error("shn_trk_out holds more RSP_OUT credits than the initial count");

  a_dat_credits_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    dat_credits <= DAT_CREDIT_W'(DAT_OUT_CREDITS))
  else $error("shn_trk_out holds more DAT_OUT credits than the initial count");

endmodule

bind shn_trk_out shn_trk_out_checker u_shn_trk_out_checker (
    .clk(clk),
    .rst_n(rst_n),
    .rsp_credits(rsp_credits),
    .dat_credits(dat_credits)
);
