module lbn_ingress_chk
  import lbn_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic                      up_req_valid,
    input logic                      up_req_ready,
    input up_req_t                   up_req,
    input logic                      up_wdata_valid,
    input logic                      up_wdata_ready,
    input up_wdata_t                 up_wdata,
    input logic                      up_wrsp_valid,
    input logic       [         1:0] up_rd_credit,
    input logic       [         1:0] up_wr_credit,
    input logic                      mnt_ing_busy,
    input logic                      txq_ing_wr_granted_s1,
    input logic                      ing_txq_ins_valid_s1,
    input logic                      ing_txq_ins_write_s1,
    input wbidx_t                    ing_txq_ins_wr_line_s1,
    input logic                      ing_txq_ins_scrub_s1,
    input logic                      ing_txq_fill_set_valid,
    input wbidx_t                    ing_txq_fill_set_idx,
    input logic                      ing_txq_fill_done_valid,
    input wbidx_t                    ing_txq_fill_done_idx,
    input logic                      ing_dp_wr_valid,
    input logic                      dp_ing_wr_ready,
    input wbidx_t                    ing_dp_wr_line,
    input logic                      ing_dp_wr_beat,
    input bmask_t                    ing_dp_wr_mask,
    input logic                      ing_dp_wr_merge,
    input logic                      ing_dp_fwd_valid,
    input logic                      dp_ing_fwd_ready,
    input rd_done_t                  ing_dp_fwd,
    input logic                      dp_ing_unpin_valid,
    input wbidx_t                    dp_ing_unpin_line,
    input logic                      dp_ing_drained_valid,
    input wbidx_t                    dp_ing_drained_line,
    input logic                      dp_ing_scrub_valid,
    input logic                      ing_dp_scrub_ready,
    input line_addr_t                dp_ing_scrub_addr,
    input logic                      ing_crg_proto_err,
    input logic                      s1_valid_q,
    input logic                      s1_scrub_q,
    input logic                      fill_q,
    input logic       [WB_LINES-1:0] line_alloc,
    input logic       [WB_LINES-1:0] line_free_q,
    input logic       [WB_LINES-1:0] drained_q,
    input logic       [WB_LINES-1:0] drained_now,
    input logic       [WB_LINES-1:0] line_pin,
    input logic                      wrsp_push,
    input logic                      wrsp_in_ready
);

  logic up_req_fire;
  logic beat_fire;
  logic [WB_LINES-1:0] fill_start;
  logic [WB_LINES-1:0] fill_pending_q;
  int unsigned fill_beats_q;
  int read_credits_q;
  int write_credits_q;

  assign up_req_fire = up_req_valid && up_req_ready;
  assign beat_fire   = ing_dp_wr_valid && dp_ing_wr_ready;

  // credits held by the upstream
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_credits_q  <= UP_RD_CREDITS;
      write_credits_q <= UP_WR_CREDITS;
    end else begin
      read_credits_q  <= read_credits_q + int'(up_rd_credit) - int'(up_req_fire && !up_req.write);
      write_credits_q <= write_credits_q + int'(up_wr_credit) - int'(up_req_fire && up_req.write);
    end
  end

  // fill-pending shadow, set by the decision and cleared by the last beat
  always_comb begin
    fill_start = '0;
    if (ing_txq_ins_valid_s1 && ing_txq_ins_write_s1) fill_start[ing_txq_ins_wr_line_s1] = 1'b1;
    if (ing_txq_fill_set_valid) fill_start[ing_txq_fill_set_idx] = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_pending_q <= '0;
      fill_beats_q   <= 0;
    end else begin
      for (int unsigned line = 0; line < WB_LINES; line++) begin
        if (fill_start[line]) fill_pending_q[line] <= 1'b1;
        else if (ing_txq_fill_done_valid && 32'(ing_txq_fill_done_idx) == line) begin
          fill_pending_q[line] <= 1'b0;
        end
      end
      if (ing_txq_fill_done_valid) fill_beats_q <= 0;
      else if (beat_fire) fill_beats_q <= fill_beats_q + 1;
    end
  end

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // nothing accepted in reset or while maintenance holds the ingress
  reset_closed_a :
  assert property (disable iff (1'b0) !rst_n ##1 !rst_n |-> !up_req_ready && !up_wdata_ready
                   && !ing_dp_scrub_ready && !ing_dp_wr_valid && !ing_dp_fwd_valid
                   && !ing_txq_ins_valid_s1 && !up_wrsp_valid && up_rd_credit == '0
                   && up_wr_credit == '0);

  busy_closed_a :
  assert property (mnt_ing_busy |-> !up_req_ready && !up_wdata_ready && !ing_dp_scrub_ready
                   && !ing_dp_wr_valid);

  control_known_a :
  assert property (!$isunknown(
      {
        up_req_ready,
        up_wdata_ready,
        up_wrsp_valid,
        up_rd_credit,
        up_wr_credit,
        ing_txq_ins_valid_s1,
        ing_txq_fill_set_valid,
        ing_txq_fill_done_valid,
        ing_dp_wr_valid,
        ing_dp_fwd_valid,
        ing_dp_scrub_ready,
        ing_crg_proto_err
      }
  ));

  // credits
  read_credit_bound_a :
  assert property (read_credits_q <= UP_RD_CREDITS);

  write_credit_bound_a :
  assert property (write_credits_q <= UP_WR_CREDITS);

  // write-buffer lines
  alloc_once_a :
  assert property ($onehot0(line_alloc) && (line_alloc & ~line_free_q) == '0);

  scrub_line_a :
  assert property (ing_txq_ins_valid_s1 && ing_txq_ins_write_s1
                   |-> (ing_txq_ins_wr_line_s1 == wbidx_t'(WB_SCRUB_LINE)) == ing_txq_ins_scrub_s1);

  drained_line_a :
  assert property (dp_ing_drained_valid
                   |-> !line_free_q[dp_ing_drained_line] && !drained_q[dp_ing_drained_line]);

  // the line release leaves out pins taken in its own cycle
  pin_drained_line_a :
  assert property ((line_pin & (drained_q | drained_now)) == '0);

  unpin_line_a :
  assert property (dp_ing_unpin_valid |-> !line_free_q[dp_ing_unpin_line]);

  // one write fills at a time and its target stays fill-pending until both beats are in
  one_fill_a :
  assert property ($onehot0(fill_pending_q | fill_start));

  no_decision_in_fill_a :
  assert property (fill_q |-> !ing_txq_ins_valid_s1 && !ing_txq_fill_set_valid);

  beat_target_a :
  assert property (ing_dp_wr_valid |-> fill_pending_q[ing_dp_wr_line] || fill_start[ing_dp_wr_line]);

  fill_done_target_a :
  assert property (ing_txq_fill_done_valid
                   |-> fill_pending_q[ing_txq_fill_done_idx] && fill_beats_q == 1 && beat_fire
                   && ing_dp_wr_beat && ing_dp_wr_line == ing_txq_fill_done_idx);

  fill_merge_a :
  assert property (ing_dp_wr_valid && fill_start[ing_dp_wr_line]
                   |-> ing_dp_wr_merge == ing_txq_fill_set_valid && !ing_dp_wr_beat);

  scrub_mask_a :
  assert property (ing_dp_wr_valid && s1_scrub_q |-> ing_dp_wr_mask == '0);

  // nothing is decided against a write in its push cycle
  granted_no_decision_a :
  assert property (txq_ing_wr_granted_s1
                   |-> !ing_txq_ins_valid_s1 && !ing_txq_fill_set_valid && line_pin == '0);

  // write responses
  response_space_a :
  assert property (wrsp_push |-> wrsp_in_ready && s1_valid_q && !s1_scrub_q);

  // protocol error pulses
  proto_pulse_a :
  assert property (ing_crg_proto_err |=> !ing_crg_proto_err);

  // handshakes hold while valid and not ready
  up_req_stable_a :
  assert property (up_req_valid && !up_req_ready |=> up_req_valid && $stable(up_req));

  up_wdata_stable_a :
  assert property (up_wdata_valid && !up_wdata_ready |=> up_wdata_valid && $stable(up_wdata));

  scrub_stable_a :
  assert property (dp_ing_scrub_valid && !ing_dp_scrub_ready |=> dp_ing_scrub_valid && $stable(
      dp_ing_scrub_addr
  ));

  forward_stable_a :
  assert property (ing_dp_fwd_valid && !dp_ing_fwd_ready |=> ing_dp_fwd_valid && $stable(
      ing_dp_fwd
  ));

  // maintenance may withdraw a waiting beat, which is the only exception
  write_beat_stable_a :
  assert property (ing_dp_wr_valid && !dp_ing_wr_ready
                   |=> mnt_ing_busy || (ing_dp_wr_valid && $stable(
      {ing_dp_wr_line, ing_dp_wr_beat, ing_dp_wr_merge, ing_dp_wr_mask}
  )));

  // cover points
  two_line_release_c :
  cover property (up_wr_credit == 2'd3);

  read_credit_pair_c :
  cover property (up_rd_credit == 2'd2);

  scrub_c :
  cover property (ing_txq_ins_valid_s1 && ing_txq_ins_scrub_s1);

  beat_with_decision_c :
  cover property (beat_fire && !fill_q);

endmodule

bind lbn_ingress lbn_ingress_chk ingress_chk (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .up_req_valid           (up_req_valid),
    .up_req_ready           (up_req_ready),
    .up_req                 (up_req),
    .up_wdata_valid         (up_wdata_valid),
    .up_wdata_ready         (up_wdata_ready),
    .up_wdata               (up_wdata),
    .up_wrsp_valid          (up_wrsp_valid),
    .up_rd_credit           (up_rd_credit),
    .up_wr_credit           (up_wr_credit),
    .mnt_ing_busy           (mnt_ing_busy),
    .txq_ing_wr_granted_s1  (txq_ing_wr_granted_s1),
    .ing_txq_ins_valid_s1   (ing_txq_ins_valid_s1),
    .ing_txq_ins_write_s1   (ing_txq_ins_s1.write),
    .ing_txq_ins_wr_line_s1 (ing_txq_ins_s1.wr_line),
    .ing_txq_ins_scrub_s1   (ing_txq_ins_s1.scrub),
    .ing_txq_fill_set_valid (ing_txq_fill_set_valid),
    .ing_txq_fill_set_idx   (ing_txq_fill_set_idx),
    .ing_txq_fill_done_valid(ing_txq_fill_done_valid),
    .ing_txq_fill_done_idx  (ing_txq_fill_done_idx),
    .ing_dp_wr_valid        (ing_dp_wr_valid),
    .dp_ing_wr_ready        (dp_ing_wr_ready),
    .ing_dp_wr_line         (ing_dp_wr_line),
    .ing_dp_wr_beat         (ing_dp_wr_beat),
    .ing_dp_wr_mask         (ing_dp_wr_mask),
    .ing_dp_wr_merge        (ing_dp_wr_merge),
    .ing_dp_fwd_valid       (ing_dp_fwd_valid),
    .dp_ing_fwd_ready       (dp_ing_fwd_ready),
    .ing_dp_fwd             (ing_dp_fwd),
    .dp_ing_unpin_valid     (dp_ing_unpin_valid),
    .dp_ing_unpin_line      (dp_ing_unpin_line),
    .dp_ing_drained_valid   (dp_ing_drained_valid),
    .dp_ing_drained_line    (dp_ing_drained_line),
    .dp_ing_scrub_valid     (dp_ing_scrub_valid),
    .ing_dp_scrub_ready     (ing_dp_scrub_ready),
    .dp_ing_scrub_addr      (dp_ing_scrub_addr),
    .ing_crg_proto_err      (ing_crg_proto_err),
    .s1_valid_q             (s1_valid_q),
    .s1_scrub_q             (s1_req_q.scrub),
    .fill_q                 (fill_q),
    .line_alloc             (line_alloc),
    .line_free_q            (line_free_q),
    .drained_q              (drained_q),
    .drained_now            (drained_now),
    .line_pin               (u_hazard.pin_increment),
    .wrsp_push              (wrsp_push),
    .wrsp_in_ready          (wrsp_in_ready)
);
