// Round-robin tree arbiter

module pza_rr_arb #(
    parameter int N = 9
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic [N-1:0] request,
    input  logic         advance,
    output logic [N-1:0] grant
);

  localparam int Levels = (N > 1) ? $clog2(N) : 1;
  localparam int Leaves = 1 << Levels;

  // Node k has children 2k and 2k+1, and leaf i is node Leaves+i. Verilator
  // splits the tree vectors by bit because each bit feeds its neighbours.
  logic [  Leaves-1:1] last_right_q;
  logic [  Leaves-1:1] pick_right;
  logic [2*Leaves-1:1] node_request  /* verilator split_var */;
  logic [2*Leaves-1:1] node_ahead  /* verilator split_var */;
  logic [  Leaves-1:1] node_wrap;
  // Leaves past N pad the tree to a power of two and never request.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [2*Leaves-1:1] node_grant  /* verilator split_var */;
  /* verilator lint_on UNUSEDSIGNAL */

  // Gather requests, and those after the last grant, at the leaves
  assign node_request[2*Leaves-1:Leaves] = Leaves'(request);
  assign node_ahead[2*Leaves-1:Leaves] = '0;
  assign node_grant[1] = node_request[1];
  assign node_wrap[1] = !node_ahead[1];

  // Cells follow the two-input contention resolver of the dissertation on a
  // low-power Clos-network PCIe switch fabric, Chapter 5.1. A flag leaves a side
  // only once that side has no request after its last grant, so the whole tree
  // keeps one round-robin order.
  for (genvar node = 1; node < Leaves; node++) begin : g_cell
    // Pass requests up
    assign node_request[node] = node_request[2*node] | node_request[2*node+1];
    assign node_ahead[node] = last_right_q[node] ? node_ahead[2*node+1] :
        (node_ahead[2*node] | node_request[2*node+1]);

    // Pick a side, from the start of the subtree once it wraps
    assign pick_right[node] = node_wrap[node] ? !node_request[2*node] :
        (last_right_q[node] | !node_ahead[2*node]);
    assign node_grant[2*node] = node_grant[node] & !pick_right[node];
    assign node_grant[2*node+1] = node_grant[node] & pick_right[node];
    if (2 * node < Leaves) begin : g_inner
      assign node_wrap[2*node]   = node_wrap[node];
      assign node_wrap[2*node+1] = node_wrap[node] | !last_right_q[node];
    end

    // Move the flag when the grant through this cell is used
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        last_right_q[node] <= 1'b0;
      end else if (advance && node_grant[node]) begin
        last_right_q[node] <= pick_right[node];
      end
    end
  end

  assign grant = node_grant[Leaves+:N];

endmodule
