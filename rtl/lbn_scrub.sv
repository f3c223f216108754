module lbn_scrub
  import lbn_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic        scrub_enable,
    input logic [15:0] scrub_interval,

    // patrol address load and read back
    input  logic       crg_dp_scrub_load,
    input  line_addr_t crg_dp_scrub_addr,
    output line_addr_t dp_crg_scrub_next,

    // patrol reads through the maintenance unit
    output logic       dp_mnt_scrub_valid,
    input  logic       mnt_dp_scrub_ready,
    output line_addr_t dp_mnt_scrub_addr,
    input  logic       mnt_dp_scrub_hold,

    // checked scrub reads
    input logic       scrub_result_valid,
    input logic       scrub_result_single,
    input line_addr_t scrub_result_addr,

    // corrections through the ingress
    output logic       dp_ing_scrub_valid,
    input  logic       ing_dp_scrub_ready,
    output line_addr_t dp_ing_scrub_addr,
    output logic       dp_crg_scrub_fix
);

  // interval timer
  logic [15:0] interval_count_q;
  logic [15:0] interval_count_next;
  logic        interval_reached_q;
  logic        request_valid_q;
  logic        request_taken;
  logic        request_raise;
  logic        counting;

  assign request_taken = request_valid_q && mnt_dp_scrub_ready;
  assign counting = scrub_enable && !mnt_dp_scrub_hold && !request_valid_q;
  assign request_raise = counting && interval_reached_q;

  always_comb begin
    interval_count_next = interval_count_q;
    if (!scrub_enable || request_taken) begin
      interval_count_next = '0;
    end else if (counting) begin
      interval_count_next = interval_count_q + 1'b1;
    end
  end

  // The interval is compared a cycle ahead for each next count, and the late handshake only picks
  // the result, so a new interval takes effect a cycle after its write and the raise stays off
  // the patrol address mux.
  logic reached_restart;
  logic reached_step;
  logic reached_hold;
  logic reached_next;

  assign reached_restart = 16'd1 >= scrub_interval;
  assign reached_step = interval_count_q + 16'd2 >= scrub_interval;
  assign reached_hold = interval_count_q + 16'd1 >= scrub_interval;

  always_comb begin
    reached_next = reached_hold;
    if (!scrub_enable || request_taken) begin
      reached_next = reached_restart;
    end else if (counting) begin
      reached_next = reached_step;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      interval_count_q   <= '0;
      interval_reached_q <= 1'b0;
    end else begin
      interval_count_q   <= interval_count_next;
      interval_reached_q <= reached_next;
    end
  end

  // A request stays up until it is taken, even if scrubbing is turned off meanwhile.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_valid_q <= 1'b0;
    end else if (request_taken) begin
      request_valid_q <= 1'b0;
    end else if (request_raise) begin
      request_valid_q <= 1'b1;
    end
  end

  // A request keeps the address it was raised with, so a load only moves the next one.
  line_addr_t next_addr;
  line_addr_t next_addr_q;
  line_addr_t request_addr_q;

  assign next_addr = crg_dp_scrub_load ? crg_dp_scrub_addr : next_addr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_addr_q <= '0;
    end else if (crg_dp_scrub_load || request_raise) begin
      next_addr_q <= request_raise ? next_addr + 1'b1 : next_addr;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_addr_q <= '0;
    end else if (request_raise) begin
      request_addr_q <= next_addr;
    end
  end

  assign dp_mnt_scrub_valid = request_valid_q;
  assign dp_mnt_scrub_addr  = request_addr_q;
  assign dp_crg_scrub_next  = next_addr_q;

  // One correction waits at a time. A single-bit error found meanwhile is left for the next pass.
  logic       fix_valid_q;
  line_addr_t fix_addr_q;
  logic       fix_taken;
  logic       fix_log_q;

  assign fix_taken = fix_valid_q && ing_dp_scrub_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fix_valid_q <= 1'b0;
    end else if (fix_taken) begin
      fix_valid_q <= 1'b0;
    end else if (scrub_result_valid && scrub_result_single) begin
      fix_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fix_addr_q <= '0;
    end else if (scrub_result_valid && scrub_result_single && !fix_valid_q) begin
      fix_addr_q <= scrub_result_addr;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fix_log_q <= 1'b0;
    end else begin
      fix_log_q <= fix_taken;
    end
  end

  assign dp_ing_scrub_valid = fix_valid_q;
  assign dp_ing_scrub_addr  = fix_addr_q;
  assign dp_crg_scrub_fix   = fix_log_q;

endmodule
