module lbn_hazard_chk
  import lbn_pkg::*;
#(
    parameter int unsigned PIN_WIDTH = 2
) (
    input logic                                     clk,
    input logic                                     rst_n,
    input logic                                     ing_hz_valid_s1,
    input logic                                     ing_hz_write_s1,
    input logic                                     ing_hz_scrub_s1,
    input logic                                     ing_hz_tag_busy_s1,
    input logic                                     ing_hz_fwd_space_s1,
    input logic                                     ing_hz_line_free_s1,
    input logic                                     ing_hz_wrsp_space_s1,
    input logic       [RQ_DEPTH-1:0]                txq_ing_rd_match_s1,
    input logic       [WQ_DEPTH-1:0]                txq_ing_wr_match_s1,
    input logic                                     txq_ing_wr_full_s1,
    input logic                                     txq_ing_wr_granted_s1,
    input logic                                     txq_ing_rd_space,
    input logic                                     dp_ing_unpin_valid,
    input wbidx_t                                   dp_ing_unpin_line,
    input hz_action_e                               hz_ing_action_s1,
    input logic       [WB_LINES-1:0]                hz_ing_unpinned,
    input logic       [WB_LINES-1:0][PIN_WIDTH-1:0] pin_count_q
);

  logic [WB_LINES-1:0] line_at_limit;
  logic [WB_LINES-1:0] line_pinned;
  logic [WB_LINES-1:0] line_unpin;
  logic [WB_LINES-1:0] line_pin;
  logic [WB_LINES-1:0] unpinned_next;
  logic read_hit;
  logic write_hit;
  logic match_pinned;
  logic match_at_limit;
  logic match_granted;
  logic read_request;
  logic write_request;

  always_comb begin
    for (int unsigned line = 0; line < WB_LINES; line++) begin
      line_at_limit[line] = 32'(pin_count_q[line]) == PIN_MAX;
      line_pinned[line] = pin_count_q[line] != '0;
      line_unpin[line] = dp_ing_unpin_valid && 32'(dp_ing_unpin_line) == line;
      line_pin[line] = (hz_ing_action_s1 == HZ_READ_LINK || hz_ing_action_s1 == HZ_READ_FWD)
          && txq_ing_wr_match_s1[line];
      unpinned_next[line] = 32'(pin_count_q[line]) == 32'(line_unpin[line]);
    end
  end

  assign read_hit = |txq_ing_rd_match_s1;
  assign write_hit = |txq_ing_wr_match_s1;
  assign match_pinned = |(txq_ing_wr_match_s1 & line_pinned);
  assign match_at_limit = |(txq_ing_wr_match_s1 & line_at_limit);
  assign match_granted = txq_ing_wr_granted_s1;
  assign read_request = ing_hz_valid_s1 && !ing_hz_write_s1;
  assign write_request = ing_hz_valid_s1 && ing_hz_write_s1;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // lookup answer
  write_match_onehot_a :
  assert property (ing_hz_valid_s1 |-> $onehot0(txq_ing_wr_match_s1));

  action_known_a :
  assert property (!$isunknown(hz_ing_action_s1));

  // pin counts stay within 0..PIN_MAX
  pin_overflow_a :
  assert property ((line_pin & ~line_unpin & line_at_limit) == '0);

  pin_underflow_a :
  assert property ((line_unpin & ~line_pin & ~line_pinned) == '0);

  unpinned_a :
  assert property (hz_ing_unpinned == unpinned_next);

  // decision table
  idle_hold_a :
  assert property (!ing_hz_valid_s1 |-> hz_ing_action_s1 == HZ_HOLD);

  read_action_a :
  assert property (read_request |-> hz_ing_action_s1 inside {HZ_HOLD, HZ_READ_NEW, HZ_READ_LINK,
                                                             HZ_READ_FWD});

  write_action_a :
  assert property (write_request |-> hz_ing_action_s1 inside {HZ_HOLD, HZ_WRITE_NEW,
                                                              HZ_WRITE_MERGE});

  busy_tag_hold_a :
  assert property (read_request && ing_hz_tag_busy_s1 |-> hz_ing_action_s1 == HZ_HOLD);

  pin_limit_hold_a :
  assert property (read_request && match_at_limit |-> hz_ing_action_s1 == HZ_HOLD);

  granted_matched_a :
  assert property (txq_ing_wr_granted_s1 |-> write_hit);

  granted_hold_a :
  assert property (ing_hz_valid_s1 && match_granted |-> hz_ing_action_s1 == HZ_HOLD);

  read_new_a :
  assert property (read_request && !ing_hz_tag_busy_s1 && !write_hit
                   |-> hz_ing_action_s1 == (txq_ing_rd_space ? HZ_READ_NEW : HZ_HOLD));

  read_forward_a :
  assert property (read_request && !ing_hz_tag_busy_s1 && write_hit && !match_granted
                   && !match_at_limit && txq_ing_wr_full_s1
                   |-> hz_ing_action_s1 == (ing_hz_fwd_space_s1 ? HZ_READ_FWD : HZ_HOLD));

  read_link_a :
  assert property (read_request && !ing_hz_tag_busy_s1 && write_hit && !match_granted
                   && !match_at_limit && !txq_ing_wr_full_s1
                   |-> hz_ing_action_s1 == (txq_ing_rd_space ? HZ_READ_LINK : HZ_HOLD));

  write_after_read_hold_a :
  assert property (write_request && read_hit |-> hz_ing_action_s1 == HZ_HOLD);

  response_space_hold_a :
  assert property (write_request && !ing_hz_scrub_s1 && !ing_hz_wrsp_space_s1
                   |-> hz_ing_action_s1 == HZ_HOLD);

  write_merge_a :
  assert property (write_request && !read_hit && (ing_hz_scrub_s1 || ing_hz_wrsp_space_s1)
                   && write_hit && !match_granted && !match_pinned
                   |-> hz_ing_action_s1 == HZ_WRITE_MERGE);

  write_new_a :
  assert property (write_request && !read_hit && (ing_hz_scrub_s1 || ing_hz_wrsp_space_s1)
                   && !match_granted && !(write_hit && !match_pinned)
                   |-> hz_ing_action_s1 == (ing_hz_line_free_s1 ? HZ_WRITE_NEW : HZ_HOLD));

  // cover points
  forward_c :
  cover property (hz_ing_action_s1 == HZ_READ_FWD);

  link_c :
  cover property (hz_ing_action_s1 == HZ_READ_LINK);

  merge_c :
  cover property (hz_ing_action_s1 == HZ_WRITE_MERGE);

  pinned_write_c :
  cover property (hz_ing_action_s1 == HZ_WRITE_NEW && write_hit);

  pin_limit_c :
  cover property (read_request && match_at_limit);

  granted_read_hold_c :
  cover property (read_request && !ing_hz_tag_busy_s1 && match_granted);

  granted_write_hold_c :
  cover property (write_request && !read_hit && match_granted);

endmodule

bind lbn_hazard lbn_hazard_chk #(
    .PIN_WIDTH(PinWidth)
) hazard_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .ing_hz_valid_s1      (ing_hz_valid_s1),
    .ing_hz_write_s1      (ing_hz_write_s1),
    .ing_hz_scrub_s1      (ing_hz_scrub_s1),
    .ing_hz_tag_busy_s1   (ing_hz_tag_busy_s1),
    .ing_hz_fwd_space_s1  (ing_hz_fwd_space_s1),
    .ing_hz_line_free_s1  (ing_hz_line_free_s1),
    .ing_hz_wrsp_space_s1 (ing_hz_wrsp_space_s1),
    .txq_ing_rd_match_s1  (txq_ing_rd_match_s1),
    .txq_ing_wr_match_s1  (txq_ing_wr_match_s1),
    .txq_ing_wr_full_s1   (txq_ing_wr_full_s1),
    .txq_ing_wr_granted_s1(txq_ing_wr_granted_s1),
    .txq_ing_rd_space     (txq_ing_rd_space),
    .dp_ing_unpin_valid   (dp_ing_unpin_valid),
    .dp_ing_unpin_line    (dp_ing_unpin_line),
    .hz_ing_action_s1     (hz_ing_action_s1),
    .hz_ing_unpinned      (hz_ing_unpinned),
    .pin_count_q          (pin_count_q)
);
