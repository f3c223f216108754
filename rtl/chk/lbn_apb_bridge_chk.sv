module lbn_apb_bridge_chk
  import lbn_pkg::*;
(
    input logic                  pclk,
    input logic                  presetn,
    input logic                  clk,
    input logic                  rst_n,
    input logic                  psel,
    input logic                  penable,
    input logic                  pwrite,
    input logic [APB_ADDR_W-1:0] paddr,
    input logic [APB_DATA_W-1:0] pwdata,
    input logic [APB_DATA_W-1:0] prdata,
    input logic                  pready,
    input logic                  pslverr,
    input logic                  apb_core_req_q,
    input logic                  apb_busy_q,
    input logic                  apb_done_q,
    input logic                  apb_launch,
    input logic                  apb_link_up,
    input logic                  apb_core_write_q,
    input logic [APB_ADDR_W-1:0] apb_core_addr_q,
    input logic [APB_DATA_W-1:0] apb_core_wdata_q,
    input logic                  core_up,
    input logic                  core_serve,
    input logic                  core_busy_q,
    input logic                  core_apb_ack_q,
    input logic                  core_apb_clear_q,
    input logic                  apb_core_req_sync,
    input logic                  apb_core_clear_sync,
    input logic                  brg_grg_valid,
    input logic                  brg_grg_write,
    input logic [APB_ADDR_W-1:0] brg_grg_addr,
    input logic                  grg_brg_valid
);

  // transfer bookkeeping on the apb side
  logic answered_q;

  always_ff @(posedge pclk or negedge presetn) begin
    if (!presetn) begin
      answered_q <= 1'b0;
    end else if (psel && !penable) begin
      answered_q <= 1'b0;
    end else if (pready) begin
      answered_q <= 1'b1;
    end
  end

  // apb master behaviour
  setup_then_access_a :
  assert property (@(posedge pclk) disable iff (!presetn) psel && !penable |=> psel && penable);

  access_stable_a :
  assert property (@(posedge pclk) disable iff (!presetn)
      psel && penable && !pready |=> psel && penable && $stable(
      {pwrite, paddr, pwdata}
  ));

  // responses
  pready_access_only_a :
  assert property (@(posedge pclk) disable iff (!presetn) pready |-> psel && penable);

  pslverr_with_pready_a :
  assert property (@(posedge pclk) disable iff (!presetn) pslverr |-> pready);

  one_response_per_transfer_a :
  assert property (@(posedge pclk) disable iff (!presetn) pready |-> !answered_q);

  response_needs_request_a :
  assert property (@(posedge pclk) disable iff (!presetn) $rose(apb_done_q) |-> $past(psel));

  response_known_a :
  assert property (@(posedge pclk) disable iff (!presetn) !$isunknown({pready, pslverr}));

  read_data_known_a :
  assert property (@(posedge pclk) disable iff (!presetn) pready |-> !$isunknown(prdata));

  // request level and its bundle
  launch_when_up_a :
  assert property (@(posedge pclk) disable iff (!presetn) apb_launch |-> apb_link_up);

  request_rises_on_launch_a :
  assert property (@(posedge pclk) disable iff (!presetn) $rose(
      apb_core_req_q
  ) |-> $past(
      apb_launch
  ));

  request_held_while_busy_a :
  assert property (@(posedge pclk) disable iff (!presetn) apb_busy_q == apb_core_req_q);

  bundle_stable_a :
  assert property (@(posedge pclk) disable iff (!presetn) apb_core_req_q && $past(
      apb_core_req_q
  ) |-> $stable(
      {apb_core_write_q, apb_core_addr_q, apb_core_wdata_q}
  ));

  // core side
  serve_on_request_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      core_serve |-> core_up && apb_core_req_sync && !apb_core_clear_sync);

  no_access_while_clearing_a :
  assert property (@(posedge clk) disable iff (!rst_n) brg_grg_valid |-> !core_apb_clear_q);

  access_after_serve_a :
  assert property (@(posedge clk) disable iff (!rst_n) brg_grg_valid |-> $past(core_serve));

  one_answer_per_access_a :
  assert property (@(posedge clk) disable iff (!rst_n) brg_grg_valid |=> grg_brg_valid);

  answer_needs_access_a :
  assert property (@(posedge clk) disable iff (!rst_n) grg_brg_valid |-> core_busy_q);

  ack_after_answer_a :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      core_apb_ack_q
  ) |-> $past(
      grg_brg_valid
  ));

  access_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(brg_grg_valid));

  access_fields_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) brg_grg_valid |-> !$isunknown(
      {brg_grg_write, brg_grg_addr}
  ));

  // coverage
  refused_c :
  cover property (@(posedge pclk) disable iff (!presetn) pready && pslverr);

  served_c :
  cover property (@(posedge clk) disable iff (!rst_n) core_serve);

  cov_core_reset_alone :
  cover property (@(posedge pclk) presetn && !rst_n);

  cov_apb_reset_alone :
  cover property (@(posedge clk) rst_n && !presetn);

endmodule

bind lbn_apb_bridge lbn_apb_bridge_chk u_apb_bridge_chk (
    .pclk               (pclk),
    .presetn            (presetn),
    .clk                (clk),
    .rst_n              (rst_n),
    .psel               (psel),
    .penable            (penable),
    .pwrite             (pwrite),
    .paddr              (paddr),
    .pwdata             (pwdata),
    .prdata             (prdata),
    .pready             (pready),
    .pslverr            (pslverr),
    .apb_core_req_q     (apb_core_req_q),
    .apb_busy_q         (apb_busy_q),
    .apb_done_q         (apb_done_q),
    .apb_launch         (apb_launch),
    .apb_link_up        (apb_link_up),
    .apb_core_write_q   (apb_core_write_q),
    .apb_core_addr_q    (apb_core_addr_q),
    .apb_core_wdata_q   (apb_core_wdata_q),
    .core_up            (core_up),
    .core_serve         (core_serve),
    .core_busy_q        (core_busy_q),
    .core_apb_ack_q     (core_apb_ack_q),
    .core_apb_clear_q   (core_apb_clear_q),
    .apb_core_req_sync  (apb_core_req_sync),
    .apb_core_clear_sync(apb_core_clear_sync),
    .brg_grg_valid      (brg_grg_valid),
    .brg_grg_write      (brg_grg_write),
    .brg_grg_addr       (brg_grg_addr),
    .grg_brg_valid      (grg_brg_valid)
);
