// Credit count of one inbound channel at every port, for smn_router_check

module smn_router_credit_check #(
    parameter  int unsigned PORTS  = 17,
    parameter  int unsigned SLICES = 16,
    parameter  int unsigned DEPTH  = 16,
    parameter  int unsigned PortW  = 5,
    parameter  bit          COVER  = 1'b0,
    localparam int unsigned CountW = $clog2(DEPTH + SLICES + 1) + 1,
    localparam int unsigned IdleW  = $clog2(DEPTH + 4) + 1
) (
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic                         init_done_i,
    input logic [ PORTS-1:0]            valid_i,
    input logic [ PORTS-1:0]            credit_i,
    input logic [SLICES-1:0]            delivered_i,
    input logic [SLICES-1:0][PortW-1:0] delivered_port_i,
    input logic [ PORTS-1:0]            dropped_i
);

  for (genvar p = 0; p < PORTS; p++) begin : g_port
    logic [CountW-1:0] held_q;
    logic [CountW-1:0] inside_q;
    logic [ IdleW-1:0] idle_q;
    logic [CountW-1:0] delivered;

    // Deliveries to the slices this cycle, and a beat dropped for a missing slice
    always_comb begin
      delivered = CountW'(dropped_i[p]);
      for (int unsigned s = 0; s < SLICES; s++) begin
        if (delivered_i[s] && 32'(delivered_port_i[s]) == p) begin
          delivered = delivered + 1'b1;
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        held_q   <= '0;
        inside_q <= '0;
        idle_q   <= '0;
      end else begin
        held_q   <= held_q + CountW'(credit_i[p]) - CountW'(valid_i[p]);
        inside_q <= inside_q + CountW'(valid_i[p]) - delivered;
        if (!init_done_i || valid_i[p] || inside_q != '0) begin
          idle_q <= '0;
        end else if (32'(idle_q) < DEPTH + 3) begin
          idle_q <= idle_q + 1'b1;
        end
      end
    end

    // Environment: an agent sends only on a credit it holds
`ifdef FORMAL
    SendOnCredit :
    assume property (@(posedge clk_i) disable iff (!rst_ni) !valid_i[p] || held_q != '0);
`else
    SendOnCredit :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !valid_i[p] || held_q != '0);
`endif

    // Never more credits than places, and every message delivered at most once
    CreditsWithinDepth :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        32'(held_q) + 32'(credit_i[p]) <= DEPTH);
    DeliveredOnce :
    assert property (@(posedge clk_i) disable iff (!rst_ni) delivered <= inside_q);

    // The count of messages inside has room for the depth and one cycle of deliveries, so a
    // wrap here means the count itself is wrong and the other properties are not to be trusted.
    CountInRange :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        33'(inside_q) + 33'(valid_i[p]) < (33'd1 << CountW));

    // Credits come back once the port's messages have all left. Returns run at one a cycle, so
    // the whole depth is back at most DEPTH + 3 cycles after the last message left.
    CreditsReturned :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        32'(idle_q) < DEPTH + 3 || 32'(held_q) == DEPTH);

`ifdef FORMAL
    // The cover task must reach, on the first port, a credit given beyond the first DEPTH. Every
    // credit back after a message went through takes more cycles than the bounded tasks run, so
    // that cover is only built on request.
    if (COVER && p == 0) begin : g_cover
      logic [CountW-1:0] given_q;
      logic              sent_q;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          given_q <= '0;
          sent_q  <= 1'b0;
        end else begin
          if (credit_i[p] && 32'(given_q) <= DEPTH) begin
            given_q <= given_q + 1'b1;
          end
          sent_q <= sent_q || valid_i[p];
        end
      end

      CreditReturned :
      cover property (@(posedge clk_i) disable iff (!rst_ni) credit_i[p] && 32'(given_q) == DEPTH);
`ifdef COVER_ALL_BACK
      AllBackAfterTraffic :
      cover property (@(posedge clk_i) disable iff (!rst_ni)
          sent_q && 32'(idle_q) == DEPTH + 3 && 32'(held_q) == DEPTH);
`endif
    end
`endif
  end

endmodule
