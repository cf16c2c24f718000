// Write-back buffer

module shn_wbb
  import shn_pkg::*;
#(
    parameter  int unsigned VICTIMS = NUM_VIC,
    localparam int unsigned SLOT_W  = (VICTIMS > 1) ? $clog2(VICTIMS) : 1
) (
    input  logic                         clk,
    input  logic                         rst_n,
           shn_datin_if.wbb              datin,
    input  logic                         rd_en,
    input  logic            [SLOT_W-1:0] rd_slot,
    input  logic                         rd_beat,
    output logic            [BEAT_W-1:0] rd_data
);

  logic running;
  logic write;

  // Accept beats only out of reset
  always_ff @(posedge clk) begin
    running <= rst_n;
  end

  assign datin.ready_wbb = running && !datin.hold;

  // Skip beats the snoop engine drops
  // A clean answer that arrives after the dirty one of a broadcast victim is
  // taken off the channel but must not overwrite the dirty line.
  assign write = datin.valid && running && htid_is_victim(datin.flit.htid) && !datin.discard;

  // Store beats by slot and beat
  // Snoop data is always a full line, so byte enables are not applied.
  shn_ram_1r1w #(
      .WIDTH(BEAT_W),
      .DEPTH(VICTIMS * BEATS_PER_LINE)
  ) u_ram (
      .clk(clk),
      .rd_en(rd_en),
      .rd_addr({rd_slot, rd_beat}),
      .rd_data(rd_data),
      .wr_en(write),
      .wr_addr({datin.flit.htid[SLOT_W-1:0], datin.flit.beat}),
      .wr_data(datin.flit.data)
  );

endmodule
