// Error event selection

module shn_err_pick
  import shn_pkg::*;
#(
    parameter int unsigned EVENTS = 1,
    parameter logic [EVENTS-1:0][3:0] CODES = '0
) (
    input  logic       [EVENTS-1:0] events,
    output err_event_t              event_out
);

  // Report the lowest event bit of the cycle
  always_comb begin
    event_out = '0;
    for (int index = EVENTS - 1; index >= 0; index--) begin
      if (events[index]) begin
        event_out.valid = 1'b1;
        event_out.code  = CODES[index];
      end
    end
  end

endmodule
