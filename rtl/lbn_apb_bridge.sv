module lbn_apb_bridge
  import lbn_pkg::*;
(
    input logic pclk,
    input logic presetn,
    input logic clk,
    input logic rst_n,

    // apb
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [APB_ADDR_W-1:0] paddr,
    input  logic [APB_DATA_W-1:0] pwdata,
    output logic [APB_DATA_W-1:0] prdata,
    output logic                  pready,
    output logic                  pslverr,

    // register access in the core domain
    output logic                  brg_grg_valid,
    output logic                  brg_grg_write,
    output logic [APB_ADDR_W-1:0] brg_grg_addr,
    output logic [APB_DATA_W-1:0] brg_grg_wdata,
    input  logic                  grg_brg_valid,
    input  logic [APB_DATA_W-1:0] grg_brg_rdata,
    input  logic                  grg_brg_error
);

  // apb half
  logic                  apb_core_req_q;
  logic                  apb_core_clear_q;
  logic                  apb_core_clear_ack_q;
  logic                  apb_core_write_q;
  logic [APB_ADDR_W-1:0] apb_core_addr_q;
  logic [APB_DATA_W-1:0] apb_core_wdata_q;
  logic                  apb_busy_q;
  logic                  apb_done_q;
  logic                  apb_error_q;
  logic [APB_DATA_W-1:0] apb_rdata_q;

  // core half
  logic                  core_apb_ack_q;
  logic                  core_apb_clear_q;
  logic                  core_apb_clear_ack_q;
  logic                  core_apb_error_q;
  logic [APB_DATA_W-1:0] core_apb_rdata_q;
  logic                  core_busy_q;
  logic                  core_valid_q;
  logic                  core_write_q;
  logic [APB_ADDR_W-1:0] core_addr_q;
  logic [APB_DATA_W-1:0] core_wdata_q;

  // core levels seen from pclk
  logic                  core_apb_ack_sync;
  logic                  core_apb_clear_sync;
  logic                  core_apb_clear_ack_sync;

  // apb levels seen from clk
  logic                  apb_core_req_sync;
  logic                  apb_core_clear_sync;
  logic                  apb_core_clear_ack_sync;

  // The acknowledge resets high in the pclk domain, so after an APB reset no transfer is
  // launched before the core has been seen with its acknowledge low.
  lbn_sync #(
      .WIDTH      (3),
      .RESET_VALUE(3'b100)
  ) u_apb_sync (
      .clk       (pclk),
      .rst_n     (presetn),
      .async_data({core_apb_ack_q, core_apb_clear_q, core_apb_clear_ack_q}),
      .sync_data ({core_apb_ack_sync, core_apb_clear_sync, core_apb_clear_ack_sync})
  );

  lbn_sync #(
      .WIDTH      (3),
      .RESET_VALUE(3'b000)
  ) u_core_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .async_data({apb_core_req_q, apb_core_clear_q, apb_core_clear_ack_q}),
      .sync_data ({apb_core_req_sync, apb_core_clear_sync, apb_core_clear_ack_sync})
  );

  // apb side state
  logic apb_core_down;
  logic apb_link_up;
  logic apb_launch;
  logic apb_answer;
  logic apb_abort;
  logic apb_refuse;
  logic apb_end;

  assign apb_core_down = core_apb_clear_sync || apb_core_clear_ack_q;
  assign apb_link_up = !apb_core_down && !apb_core_clear_q && !core_apb_clear_ack_sync &&
      !core_apb_ack_sync;

  assign apb_end = psel && penable && apb_done_q;
  assign apb_abort = apb_busy_q && apb_core_down;
  assign apb_answer = apb_busy_q && !apb_core_down && core_apb_ack_sync;
  assign apb_refuse = psel && !apb_busy_q && !apb_done_q && apb_core_down;
  assign apb_launch = psel && !apb_busy_q && !apb_done_q && apb_link_up;

  // clear handshakes, pclk side
  always_ff @(posedge pclk or negedge presetn) begin
    if (!presetn) begin
      apb_core_clear_q     <= 1'b1;
      apb_core_clear_ack_q <= 1'b0;
    end else begin
      if (apb_core_clear_q && core_apb_clear_ack_sync) apb_core_clear_q <= 1'b0;
      apb_core_clear_ack_q <= core_apb_clear_sync;
    end
  end

  // request level and transfer state
  always_ff @(posedge pclk or negedge presetn) begin
    if (!presetn) begin
      apb_core_req_q <= 1'b0;
      apb_busy_q     <= 1'b0;
      apb_done_q     <= 1'b0;
      apb_error_q    <= 1'b0;
      apb_rdata_q    <= '0;
    end else begin
      if (apb_launch) begin
        apb_core_req_q <= 1'b1;
        apb_busy_q     <= 1'b1;
      end else if (apb_abort || apb_answer) begin
        apb_core_req_q <= 1'b0;
        apb_busy_q     <= 1'b0;
      end

      if (apb_end) begin
        apb_done_q <= 1'b0;
      end else if (apb_abort || apb_answer || apb_refuse) begin
        apb_done_q <= 1'b1;
      end

      if (apb_abort || apb_refuse) begin
        apb_error_q <= 1'b1;
        apb_rdata_q <= '0;
      end else if (apb_answer) begin
        apb_error_q <= core_apb_error_q;
        apb_rdata_q <= core_apb_rdata_q;
      end
    end
  end

  // bundled request, held from launch until the core has answered
  always_ff @(posedge pclk) begin
    if (apb_launch) begin
      apb_core_write_q <= pwrite;
      apb_core_addr_q  <= paddr;
      apb_core_wdata_q <= pwdata;
    end
  end

  assign pready  = apb_end;
  assign pslverr = apb_end && apb_error_q;
  assign prdata  = apb_rdata_q;

  // core side state
  logic core_up;
  logic core_idle;
  logic core_serve;
  logic core_respond;

  assign core_up = !core_apb_clear_q && !apb_core_clear_ack_sync;
  assign core_idle = !core_busy_q && !core_apb_ack_q;
  assign core_serve = core_up && core_idle && apb_core_req_sync && !apb_core_clear_sync &&
      !core_apb_clear_ack_q;
  assign core_respond = core_busy_q && grg_brg_valid;

  // clear handshakes, clk side
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      core_apb_clear_q     <= 1'b1;
      core_apb_clear_ack_q <= 1'b0;
    end else begin
      if (core_apb_clear_q && apb_core_clear_ack_sync) core_apb_clear_q <= 1'b0;
      if (!apb_core_clear_sync) begin
        core_apb_clear_ack_q <= 1'b0;
      end else if (core_idle) begin
        core_apb_clear_ack_q <= 1'b1;
      end
    end
  end

  // access and acknowledge, four-phase
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      core_busy_q    <= 1'b0;
      core_valid_q   <= 1'b0;
      core_apb_ack_q <= 1'b0;
    end else begin
      if (core_serve) begin
        core_busy_q <= 1'b1;
      end else if (core_respond) begin
        core_busy_q <= 1'b0;
      end

      core_valid_q <= core_serve;

      if (core_respond) begin
        core_apb_ack_q <= 1'b1;
      end else if (!apb_core_req_sync) begin
        core_apb_ack_q <= 1'b0;
      end
    end
  end

  // access capture and bundled response
  always_ff @(posedge clk) begin
    if (core_serve) begin
      core_write_q <= apb_core_write_q;
      core_addr_q  <= apb_core_addr_q;
      core_wdata_q <= apb_core_wdata_q;
    end
    if (core_respond) begin
      core_apb_error_q <= grg_brg_error;
      core_apb_rdata_q <= grg_brg_rdata;
    end
  end

  assign brg_grg_valid = core_valid_q;
  assign brg_grg_write = core_write_q;
  assign brg_grg_addr  = core_addr_q;
  assign brg_grg_wdata = core_wdata_q;

endmodule
