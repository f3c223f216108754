module lbn_hazard
  import lbn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // request waiting for a decision
    input logic ing_hz_valid_s1,
    input logic ing_hz_write_s1,
    input logic ing_hz_scrub_s1,
    input logic ing_hz_tag_busy_s1,
    input logic ing_hz_fwd_space_s1,
    input logic ing_hz_line_free_s1,
    input logic ing_hz_wrsp_space_s1,

    // queue lookup
    input logic [RQ_DEPTH-1:0] txq_ing_rd_match_s1,
    input logic [WQ_DEPTH-1:0] txq_ing_wr_match_s1,
    input logic                txq_ing_wr_full_s1,
    input logic                txq_ing_wr_granted_s1,
    input logic                txq_ing_rd_space,

    // pin release
    input logic   dp_ing_unpin_valid,
    input wbidx_t dp_ing_unpin_line,

    // decision
    output hz_action_e                hz_ing_action_s1,
    output logic                      hz_ing_match_s1,
    output wbidx_t                    hz_ing_match_line_s1,
    output logic       [WB_LINES-1:0] hz_ing_unpinned
);

  localparam int unsigned PinWidth = $clog2(PIN_MAX + 1);
  localparam logic [PinWidth-1:0] PinLimit = PinWidth'(PIN_MAX);

  logic [WB_LINES-1:0][PinWidth-1:0] pin_count_q;
  logic [WB_LINES-1:0] line_pinned;
  logic [WB_LINES-1:0] line_at_limit;
  logic read_hit;
  logic write_hit;
  logic match_pinned;
  logic match_at_limit;
  wbidx_t match_line;
  hz_action_e action;
  logic pin_take;
  logic [WB_LINES-1:0] pin_increment;
  logic [WB_LINES-1:0] pin_decrement;

  // pin state per write line
  always_comb begin
    for (int unsigned line = 0; line < WB_LINES; line++) begin
      line_pinned[line]   = pin_count_q[line] != '0;
      line_at_limit[line] = pin_count_q[line] == PinLimit;
    end
  end

  // match summary
  assign read_hit = |txq_ing_rd_match_s1;
  assign write_hit = |txq_ing_wr_match_s1;
  assign match_pinned = |(txq_ing_wr_match_s1 & line_pinned);
  assign match_at_limit = |(txq_ing_wr_match_s1 & line_at_limit);

  always_comb begin
    match_line = '0;
    for (int unsigned line = 0; line < WQ_DEPTH; line++) begin
      if (txq_ing_wr_match_s1[line]) match_line = match_line | wbidx_t'(line);
    end
  end

  // decision table
  always_comb begin
    action = HZ_HOLD;
    if (ing_hz_valid_s1 && !ing_hz_write_s1) begin
      if (ing_hz_tag_busy_s1 || txq_ing_wr_granted_s1) begin
        action = HZ_HOLD;
      end else if (!write_hit) begin
        if (txq_ing_rd_space) action = HZ_READ_NEW;
      end else if (match_at_limit) begin
        action = HZ_HOLD;
      end else if (txq_ing_wr_full_s1) begin
        if (ing_hz_fwd_space_s1) action = HZ_READ_FWD;
      end else if (txq_ing_rd_space) begin
        action = HZ_READ_LINK;
      end
    end else if (ing_hz_valid_s1) begin
      if (read_hit || txq_ing_wr_granted_s1) begin
        action = HZ_HOLD;
      end else if (!ing_hz_scrub_s1 && !ing_hz_wrsp_space_s1) begin
        action = HZ_HOLD;
      end else if (write_hit && !match_pinned) begin
        action = HZ_WRITE_MERGE;
      end else if (ing_hz_line_free_s1) begin
        action = HZ_WRITE_NEW;
      end
    end
  end

  // pin counts
  assign pin_take = action == HZ_READ_LINK || action == HZ_READ_FWD;

  always_comb begin
    for (int unsigned line = 0; line < WB_LINES; line++) begin
      pin_increment[line] = pin_take && txq_ing_wr_match_s1[line];
      pin_decrement[line] = dp_ing_unpin_valid && dp_ing_unpin_line == wbidx_t'(line);
    end
  end

  for (genvar line = 0; line < WB_LINES; line++) begin : g_pin
    logic [PinWidth-1:0] count_next;

    always_comb begin
      count_next = pin_count_q[line];
      if (pin_increment[line] && !pin_decrement[line]) count_next = pin_count_q[line] + 1'b1;
      else if (pin_decrement[line] && !pin_increment[line]) count_next = pin_count_q[line] - 1'b1;
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pin_count_q[line] <= '0;
      end else if (pin_increment[line] != pin_decrement[line]) begin
        pin_count_q[line] <= count_next;
      end
    end

    // A line that has drained has no write entry left to match, so no pin
    // is taken on it, and the release test leaves out this cycle's pins.
    // This keeps the lookup and the decision off the credit path.
    assign hz_ing_unpinned[line] = pin_count_q[line] == PinWidth'(pin_decrement[line]);
  end

  // outputs
  assign hz_ing_action_s1 = action;
  assign hz_ing_match_s1 = write_hit;
  assign hz_ing_match_line_s1 = match_line;

endmodule
