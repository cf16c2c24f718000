// Two-class weighted round-robin arbiter with aging

module shn_wrr_arb #(
    parameter int unsigned N = 4,
    parameter int unsigned WEIGHT_W = 4,
    parameter int unsigned AGE_W = 10
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic [    N-1:0]               req,
    input  logic [    N-1:0]               req_class,
    input  logic [      1:0][WEIGHT_W-1:0] weight,
    input  logic [AGE_W-1:0]               aging_limit,
    input  logic                           advance,
    output logic [    N-1:0]               grant,
    output logic                           grant_valid
);

  logic [       N-1:0][AGE_W-1:0] age;
  logic [       N-1:0]            aged;
  logic [         1:0][    N-1:0] class_req;
  logic [         1:0][    N-1:0] class_grant;
  logic [         1:0]            class_valid;
  logic [       N-1:0]            aged_grant;
  logic                           aged_valid;
  logic                           current_class;
  logic [WEIGHT_W-1:0]            served;
  logic                           pick_class;
  logic [  WEIGHT_W:0]            served_next;
  logic                           use_aged;
  logic                           take;

  // Split requesters by class
  assign class_req[0] = req & ~req_class;
  assign class_req[1] = req & req_class;

  // Flag requesters waiting past the limit
  always_comb begin
    for (int unsigned index = 0; index < N; index++) begin
      aged[index] = req[index] && (age[index] >= aging_limit);
    end
  end

  // Rotate within each class
  for (genvar class_index = 0; class_index < 2; class_index++) begin : g_class
    shn_rr_arb #(
        .N(N)
    ) u_class_arb (
        .clk(clk),
        .rst_n(rst_n),
        .req(class_req[class_index]),
        .advance(take && !use_aged && (pick_class == class_index[0])),
        .grant(class_grant[class_index]),
        .grant_valid(class_valid[class_index])
    );
  end

  // Rotate among aged requesters
  shn_rr_arb #(
      .N(N)
  ) u_aged_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(aged),
      .advance(take && use_aged),
      .grant(aged_grant),
      .grant_valid(aged_valid)
  );

  // Choose the class, falling over when it has no requester
  assign pick_class  = class_valid[current_class] ? current_class : !current_class;
  assign use_aged    = aged_valid;
  assign grant       = use_aged ? aged_grant : class_grant[pick_class];
  assign grant_valid = |req;
  assign take        = advance && grant_valid;

  // Count the burst of the class served
  assign served_next = (pick_class == current_class) ? {1'b0, served} + 1'b1 : (WEIGHT_W + 1)'(1);

  // Switch class once its weight is used
  // A weight of zero counts as one, so both classes always alternate at least.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      current_class <= 1'b0;
      served        <= '0;
    end else if (take && !use_aged) begin
      if (served_next >= {1'b0, weight[pick_class]}) begin
        current_class <= !pick_class;
        served        <= '0;
      end else begin
        current_class <= pick_class;
        served        <= served_next[WEIGHT_W-1:0];
      end
    end
  end

  // Age each waiting requester
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      age <= '0;
    end else begin
      for (int unsigned index = 0; index < N; index++) begin
        if (!req[index] || (take && grant[index])) begin
          age[index] <= '0;
        end else if (age[index] != '1) begin
          age[index] <= age[index] + 1'b1;
        end
      end
    end
  end

endmodule
