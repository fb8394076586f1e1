// Model of icn_sync whose first stage may take a bit of the latest input change one edge late

module icn_sync #(
    parameter WIDTH  = 1,
    parameter STAGES = 2
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire [WIDTH-1:0] d,
    output wire [WIDTH-1:0] q
);

  // Only the bits of the most recent input change since the last edge can be caught while they
  // move, so only they may resolve to their old value, each on its own. A gray count therefore
  // arrives as its previous or its current value, and bits that change together may arrive one
  // edge apart.
  logic [WIDTH-1:0] sync_stage_q         [STAGES];
  logic [WIDTH-1:0] input_now = '0;
  logic [WIDTH-1:0] input_before = '0;
  time              input_changed_at = 0;
  time              edge_at = 0;

  // set by a testbench that replays a formal trace and needs the plain two-flop delay
  bit               exact = 1'b0;

  always @(d) begin
    input_before     = input_now;
    input_now        = d;
    input_changed_at = $time;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < STAGES; i++) sync_stage_q[i] <= '0;
    end else begin
      for (int b = 0; b < WIDTH; b++) begin
        automatic bit moving = (input_changed_at > edge_at) && (d[b] != input_before[b]);
        sync_stage_q[0][b] <= (!exact && moving && ($urandom % 2 == 0)) ? input_before[b] : d[b];
      end
      for (int i = 1; i < STAGES; i++) sync_stage_q[i] <= sync_stage_q[i-1];
    end
  end

  always @(posedge clk) edge_at <= $time;

  assign q = sync_stage_q[STAGES-1];

endmodule
