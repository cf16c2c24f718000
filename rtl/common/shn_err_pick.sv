// Error event selection

module shn_err_pick
  import shn_pkg::*;
#(
    parameter int unsigned EVENTS = 1,
    parameter logic [EVENTS-1:0][3:0] CODES = '0
) (
    input  logic       [EVENTS-1:0] events,
    input  err_event_t [EVENTS-1:0] details,
    output err_event_t              event_out,
    output err_hits_t               hits
);

  // Report the lowest event bit of the cycle with what it concerns
  always_comb begin
    event_out = '0;
    for (int index = EVENTS - 1; index >= 0; index--) begin
      if (events[index]) begin
        event_out       = details[index];
        event_out.valid = 1'b1;
        event_out.code  = CODES[index];
      end
    end
  end

  // Count every event of the cycle by class
  always_comb begin
    hits = '0;
    for (int unsigned index = 0; index < EVENTS; index++) begin
      if (events[index]) begin
        hits[err_class_of(CODES[index])] = hits[err_class_of(CODES[index])] + 1'b1;
      end
    end
  end

endmodule
