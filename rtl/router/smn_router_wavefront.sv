// Two-stage wrapped wavefront allocator, one frame per two cycles
//
// A frame samples the request matrix in its first cycle and grants in its
// second. The matrix is padded to N x N and its columns are rotated so that
// the diagonal with top priority comes first; the wavefront then visits the N
// wrapped diagonals in order, two thirds in the first cycle and the rest in
// the second, and a cell wins when its row and column are still free. The
// result is a maximal matching, and the top diagonal moves on by one every
// frame. A new frame starts in the cycle after a second stage, or at once
// when the allocator is idle. Joiner grants handed in during a second stage
// are issued in the first cycle that follows, from the same registers that
// hold the frame's own grants.

`include "smn_assert.svh"

module smn_router_wavefront #(
    parameter int unsigned ROWS = 16,
    parameter int unsigned COLS = 17,
    localparam int unsigned N = (ROWS > COLS) ? ROWS : COLS,
    localparam int unsigned IndexW = $clog2(N),
    localparam int unsigned ColW = $clog2(COLS),
    localparam int unsigned LateSteps = (N + 2) / 3,
    localparam int unsigned FirstSteps = N - LateSteps
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic [ROWS-1:0][COLS-1:0] request_i,
    input  logic [ROWS-1:0]           join_grant_i,
    input  logic [ROWS-1:0][ColW-1:0] join_col_i,
    output logic                      first_o,
    output logic [ROWS-1:0]           grant_o,
    output logic [ROWS-1:0][ColW-1:0] grant_col_o
);

  logic second_q;
  logic [IndexW-1:0] rotation_q;
  logic [N-1:0] rotation_onehot_q;

  assign first_o = !second_q;

  // Rotated, padded requests: column c of row r holds column (c + rotation) mod N.
  // The requests arrive late from the slices, so they are rotated by an AND-OR
  // with a one-hot copy of the rotation kept in flops. A shifter would put
  // five levels of muxes behind every request.
  logic [ROWS-1:0][N-1:0] rotated;

  for (genvar r = 0; r < ROWS; r++) begin : g_rotate
    logic [N-1:0] row;
    assign row = N'(request_i[r]);

    for (genvar c = 0; c < N; c++) begin : g_column
      logic [N-1:0] candidates;
      for (genvar k = 0; k < N; k++) begin : g_shift
        assign candidates[k] = row[(c+k)%N];
      end
      assign rotated[r][c] = |(candidates & rotation_onehot_q);
    end
  end

  // Column of the request matrix that each rotated column stands for. It
  // depends on the rotation alone, so it is kept in flops that move with the
  // rotation, and the grants carry it with no add after the second stage.
  logic [IndexW-1:0] rotation_next;
  logic [N-1:0][IndexW-1:0] original_col_q;

  assign rotation_next = (rotation_q == IndexW'(N - 1)) ? '0 : rotation_q + 1'b1;

  for (genvar c = 0; c < N; c++) begin : g_original
    logic [IndexW:0] sum;
    assign sum = (IndexW + 1)'(c) + {1'b0, rotation_next};

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        original_col_q[c] <= IndexW'(c);
      end else if (second_q) begin
        original_col_q[c] <= IndexW'((sum >= (IndexW + 1)'(N)) ? sum - (IndexW + 1)'(N) : sum);
      end
    end
  end

  // First stage: diagonals 0 to FirstSteps - 1
  logic [ROWS-1:0] early_row_free, early_granted;
  logic [N-1:0] early_col_free;
  logic [ROWS-1:0][IndexW-1:0] early_col;

  always_comb begin
    early_row_free = '1;
    early_col_free = '1;
    early_granted = '0;
    early_col = '0;
    for (int unsigned step = 0; step < FirstSteps; step++) begin
      for (int unsigned r = 0; r < ROWS; r++) begin
        logic [IndexW-1:0] c;
        c = IndexW'((step + N - r) % N);
        if (rotated[r][c] && early_row_free[r] && early_col_free[c]) begin
          early_granted[r] = 1'b1;
          early_col[r] = original_col_q[c];
          early_row_free[r] = 1'b0;
          early_col_free[c] = 1'b0;
        end
      end
    end
  end

  // Requests of the later diagonals, indexed by step and row
  logic [LateSteps-1:0][ROWS-1:0] late_request;

  always_comb begin
    for (int unsigned step = 0; step < LateSteps; step++) begin
      for (int unsigned r = 0; r < ROWS; r++) begin
        late_request[step][r] = rotated[r][(step+FirstSteps+N-r)%N];
      end
    end
  end

  logic [ROWS-1:0] row_free_q, granted_q;
  logic [N-1:0] col_free_q;
  logic [ROWS-1:0][IndexW-1:0] col_q;
  logic [LateSteps-1:0][ROWS-1:0] late_request_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      second_q <= 1'b0;
      rotation_q <= '0;
      rotation_onehot_q <= N'(1);
      row_free_q <= '1;
      col_free_q <= '1;
      granted_q <= '0;
      col_q <= '0;
      late_request_q <= '0;
    end else if (second_q) begin
      second_q <= 1'b0;
      rotation_q <= rotation_next;
      rotation_onehot_q <= {rotation_onehot_q[N-2:0], rotation_onehot_q[N-1]};
      granted_q <= join_grant_i;
      late_request_q <= '0;
      for (int unsigned r = 0; r < ROWS; r++) begin
        col_q[r] <= IndexW'(join_col_i[r]);
      end
    end else begin
      second_q <= |request_i;
      row_free_q <= early_row_free;
      col_free_q <= early_col_free;
      granted_q <= early_granted;
      col_q <= early_col;
      late_request_q <= late_request;
    end
  end

  // Second stage: the remaining diagonals
  logic [ROWS-1:0] late_row_free, final_granted;
  logic [N-1:0] late_col_free;
  logic [ROWS-1:0][IndexW-1:0] final_col;

  always_comb begin
    late_row_free = row_free_q;
    late_col_free = col_free_q;
    final_granted = granted_q;
    final_col = col_q;
    for (int unsigned step = 0; step < LateSteps; step++) begin
      for (int unsigned r = 0; r < ROWS; r++) begin
        logic [IndexW-1:0] c;
        c = IndexW'((step + FirstSteps + N - r) % N);
        if (late_request_q[step][r] && late_row_free[r] && late_col_free[c]) begin
          final_granted[r] = 1'b1;
          final_col[r] = original_col_q[c];
          late_row_free[r] = 1'b0;
          late_col_free[c] = 1'b0;
        end
      end
    end
  end

  // In a first cycle the later diagonals hold no requests, so the grants
  // are the joiners alone and need no gate on second_q
  for (genvar r = 0; r < ROWS; r++) begin : g_grant
    assign grant_o[r] = final_granted[r];
    assign grant_col_o[r] = ColW'(final_col[r]);

    `SMN_ASSERT(GrantRequested, second_q && grant_o[r] |-> request_i[r][grant_col_o[r]])
    `SMN_ASSERT(JoinIssued, !second_q |-> grant_o[r] == $past(second_q && join_grant_i[r]))
    `SMN_ASSERT(JoinColumnIssued,
                !second_q && grant_o[r] |-> grant_col_o[r] == $past(join_col_i[r]))
    `SMN_ASSERT(JoinOnlyInSecond, !second_q |-> !join_grant_i[r])
  end

  `SMN_ASSERT(ColumnOnce, second_q |-> $countones(~late_col_free) == $countones(final_granted))
  `SMN_ASSERT(RotationInRange, 32'(rotation_q) < N)
  `SMN_ASSERT(OriginalColumn, original_col_q[0] == rotation_q)
  `SMN_ASSERT(RotationOneHot, rotation_onehot_q == N'(1) << rotation_q)

endmodule
