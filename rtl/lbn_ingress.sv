module lbn_ingress
  import lbn_pkg::*;
#(
    parameter bit ECC_EN = 1'b1
) (
    input logic clk,
    input logic rst_n,

    // upstream request and write data
    input  logic      up_req_valid,
    output logic      up_req_ready,
    input  up_req_t   up_req,
    input  logic      up_wdata_valid,
    output logic      up_wdata_ready,
    input  up_wdata_t up_wdata,

    // upstream write response and credits
    output logic       up_wrsp_valid,
    input  logic       up_wrsp_ready,
    output tag_t       up_wrsp_tag,
    output logic [1:0] up_rd_credit,
    output logic [1:0] up_wr_credit,

    // maintenance
    input  logic mnt_ing_busy,
    output logic ing_mnt_busy,

    // queue lookup and insert
    output line_addr_t                ing_txq_lookup_s1,
    output logic                      ing_txq_lookup_write_s1,
    input  logic       [RQ_DEPTH-1:0] txq_ing_rd_match_s1,
    input  logic       [WQ_DEPTH-1:0] txq_ing_wr_match_s1,
    input  logic                      txq_ing_wr_dep_valid_s1,
    input  wbidx_t                    txq_ing_wr_dep_idx_s1,
    input  logic                      txq_ing_wr_full_s1,
    input  logic                      txq_ing_wr_granted_s1,
    input  logic                      txq_ing_rd_space,
    input  logic                      txq_ing_rd_free,
    output logic                      ing_txq_ins_valid_s1,
    output txq_ins_t                  ing_txq_ins_s1,
    output logic                      ing_txq_fill_set_valid,
    output wbidx_t                    ing_txq_fill_set_idx,
    output logic                      ing_txq_fill_done_valid,
    output wbidx_t                    ing_txq_fill_done_idx,
    output logic                      ing_txq_fill_done_full,

    // write buffer
    output logic   ing_dp_wr_valid,
    input  logic   dp_ing_wr_ready,
    output wbidx_t ing_dp_wr_line,
    output logic   ing_dp_wr_beat,
    output beat_t  ing_dp_wr_data,
    output bmask_t ing_dp_wr_mask,
    output logic   ing_dp_wr_merge,

    // forwarded reads and releases
    output logic     ing_dp_fwd_valid,
    input  logic     dp_ing_fwd_ready,
    output rd_done_t ing_dp_fwd,
    input  logic     dp_ing_tag_free_valid,
    input  tag_t     dp_ing_tag_free,
    input  logic     dp_ing_unpin_valid,
    input  wbidx_t   dp_ing_unpin_line,
    input  logic     dp_ing_drained_valid,
    input  wbidx_t   dp_ing_drained_line,

    // scrub correction
    input  logic       dp_ing_scrub_valid,
    output logic       ing_dp_scrub_ready,
    input  line_addr_t dp_ing_scrub_addr,

    // protocol error log
    output logic ing_crg_proto_err,
    output tag_t ing_crg_proto_tag
);

  localparam int unsigned WrspDepth = 4;
  localparam int unsigned WrspCountWidth = $clog2(WrspDepth + 1);
  localparam wbidx_t ScrubLine = wbidx_t'(WB_SCRUB_LINE);

  // out of reset
  logic active_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) active_q <= 1'b0;
    else active_q <= 1'b1;
  end

  // stage 0 handshakes
  logic scrub_waiting;
  logic up_req_fire;
  logic scrub_fire;
  logic skid_valid_q;
  up_req_t skid_req_q;
  logic s1_valid_q;
  ing_req_t s1_req_q;
  logic s1_done;
  logic s1_open;
  logic [WB_LINES-1:0] line_free_q;

  // A waiting scrub correction closes the request port so that the ingress empties and lets it in.
  assign scrub_waiting = ECC_EN && dp_ing_scrub_valid && line_free_q[WB_SCRUB_LINE];

  assign up_req_ready = active_q && !mnt_ing_busy && !skid_valid_q && !scrub_waiting;
  assign up_req_fire = up_req_valid && up_req_ready;

  assign ing_dp_scrub_ready = ECC_EN && active_q && !mnt_ing_busy && !skid_valid_q && !s1_valid_q
      && line_free_q[WB_SCRUB_LINE];
  assign scrub_fire = dp_ing_scrub_valid && ing_dp_scrub_ready;

  assign s1_open = !s1_valid_q || s1_done;

  // skid register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skid_valid_q <= 1'b0;
    end else if (up_req_fire || (skid_valid_q && s1_open)) begin
      skid_valid_q <= up_req_fire && !s1_open;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skid_req_q <= '0;
    end else if (up_req_fire && !s1_open) begin
      skid_req_q <= up_req;
    end
  end

  // stage 1 register
  ing_req_t s1_req_next;
  logic s1_load;

  assign s1_load = s1_open && (skid_valid_q || scrub_fire || up_req_fire);

  always_comb begin
    s1_req_next = '0;
    if (skid_valid_q) begin
      s1_req_next.write    = skid_req_q.write;
      s1_req_next.critical = skid_req_q.critical;
      s1_req_next.addr     = skid_req_q.addr;
      s1_req_next.tag      = skid_req_q.tag;
    end else if (scrub_fire) begin
      s1_req_next.write = 1'b1;
      s1_req_next.addr  = dp_ing_scrub_addr;
      s1_req_next.scrub = 1'b1;
    end else begin
      s1_req_next.write    = up_req.write;
      s1_req_next.critical = up_req.critical;
      s1_req_next.addr     = up_req.addr;
      s1_req_next.tag      = up_req.tag;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
    end else if (s1_open) begin
      s1_valid_q <= s1_load;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_req_q <= '0;
    end else if (s1_load) begin
      s1_req_q <= s1_req_next;
    end
  end

  // The lookup reads its own copy of the address, kept apart from the request
  // register, because the compares in every queue entry would otherwise share
  // one buffer tree with the insert fields.
  (* keep *) line_addr_t lookup_addr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_addr_q <= '0;
    end else if (s1_load) begin
      lookup_addr_q <= s1_req_next.addr;
    end
  end

  assign ing_txq_lookup_s1 = lookup_addr_q;

  // free write-buffer line
  logic fill_q;
  logic hz_valid;
  logic tag_busy_s1;
  logic fwd_valid_q;
  logic fwd_space;
  logic line_free_any;
  logic line_free_s1;
  wbidx_t alloc_line;
  logic wrsp_in_ready;
  hz_action_e hz_action;
  logic hz_match;
  wbidx_t hz_match_line;
  logic [WB_LINES-1:0] hz_unpinned;

  always_comb begin
    alloc_line = '0;
    for (int line = WB_SCRUB_LINE - 1; line >= 0; line--) begin
      if (line_free_q[line]) alloc_line = wbidx_t'(line);
    end
  end

  assign line_free_any = |line_free_q[WB_SCRUB_LINE-1:0];
  assign line_free_s1  = s1_req_q.scrub ? line_free_q[WB_SCRUB_LINE] : line_free_any;

  // read-tag busy lookup, with this cycle's release seen
  logic [NUM_TAGS-1:0] tag_busy_q;

  assign tag_busy_s1 = tag_busy_q[s1_req_q.tag]
      && !(dp_ing_tag_free_valid && dp_ing_tag_free == s1_req_q.tag);

  // hazard decision
  assign hz_valid = s1_valid_q && !fill_q;
  assign ing_txq_lookup_write_s1 = hz_valid && s1_req_q.write;
  assign fwd_space = !fwd_valid_q || dp_ing_fwd_ready;

  lbn_hazard u_hazard (
      .clk                  (clk),
      .rst_n                (rst_n),
      .ing_hz_valid_s1      (hz_valid),
      .ing_hz_write_s1      (s1_req_q.write),
      .ing_hz_scrub_s1      (s1_req_q.scrub),
      .ing_hz_tag_busy_s1   (tag_busy_s1),
      .ing_hz_fwd_space_s1  (fwd_space),
      .ing_hz_line_free_s1  (line_free_s1),
      .ing_hz_wrsp_space_s1 (wrsp_in_ready),
      .txq_ing_rd_match_s1  (txq_ing_rd_match_s1),
      .txq_ing_wr_match_s1  (txq_ing_wr_match_s1),
      .txq_ing_wr_full_s1   (txq_ing_wr_full_s1),
      .txq_ing_wr_granted_s1(txq_ing_wr_granted_s1),
      .txq_ing_rd_space     (txq_ing_rd_space),
      .dp_ing_unpin_valid   (dp_ing_unpin_valid),
      .dp_ing_unpin_line    (dp_ing_unpin_line),
      .hz_ing_action_s1     (hz_action),
      .hz_ing_match_s1      (hz_match),
      .hz_ing_match_line_s1 (hz_match_line),
      .hz_ing_unpinned      (hz_unpinned)
  );

  logic   read_go;
  logic   fwd_go;
  logic   write_go;
  logic   merge_go;
  logic   alloc_go;
  wbidx_t new_line;

  assign read_go  = hz_action == HZ_READ_NEW || hz_action == HZ_READ_LINK || fwd_go;
  assign fwd_go   = hz_action == HZ_READ_FWD;
  assign merge_go = hz_action == HZ_WRITE_MERGE;
  assign alloc_go = hz_action == HZ_WRITE_NEW;
  assign write_go = merge_go || alloc_go;
  assign new_line = s1_req_q.scrub ? ScrubLine : alloc_line;

  // queue insert
  always_comb begin
    ing_txq_ins_valid_s1      = hz_action == HZ_READ_NEW || hz_action == HZ_READ_LINK || alloc_go;
    ing_txq_ins_s1            = '0;
    ing_txq_ins_s1.write      = s1_req_q.write;
    ing_txq_ins_s1.critical   = s1_req_q.critical && !s1_req_q.write;
    ing_txq_ins_s1.addr       = s1_req_q.addr;
    ing_txq_ins_s1.tag        = s1_req_q.tag;
    ing_txq_ins_s1.scrub      = s1_req_q.scrub;
    ing_txq_ins_s1.link_idx   = hz_match_line;
    ing_txq_ins_s1.link_valid = hz_action == HZ_READ_LINK;
    if (s1_req_q.write) begin
      ing_txq_ins_s1.wr_line   = new_line;
      ing_txq_ins_s1.dep_valid = hz_match;
      ing_txq_ins_s1.dep_idx   = hz_match_line;
    end else begin
      ing_txq_ins_s1.dep_valid = txq_ing_wr_dep_valid_s1 && hz_match;
      ing_txq_ins_s1.dep_idx   = txq_ing_wr_dep_idx_s1;
    end
  end

  assign ing_txq_fill_set_valid = merge_go;
  assign ing_txq_fill_set_idx   = hz_match_line;

  // write beats
  wbidx_t fill_line_q;
  logic   fill_merge_q;
  logic   fill_beat_q;
  logic   fill_full_q;
  logic   fill_active;
  logic   beat_fire;
  logic   last_beat;
  logic   beat_full;

  assign fill_active = fill_q || write_go;

  assign ing_dp_wr_valid = fill_active && !mnt_ing_busy && (s1_req_q.scrub || up_wdata_valid);
  assign ing_dp_wr_line = fill_q ? fill_line_q : (merge_go ? hz_match_line : new_line);
  assign ing_dp_wr_beat = fill_beat_q;
  assign ing_dp_wr_data = up_wdata.data;
  assign ing_dp_wr_mask = s1_req_q.scrub ? '0 : up_wdata.mask;
  assign ing_dp_wr_merge = fill_q ? fill_merge_q : merge_go;

  assign up_wdata_ready = fill_active && !mnt_ing_busy && !s1_req_q.scrub && dp_ing_wr_ready;

  assign beat_fire = ing_dp_wr_valid && dp_ing_wr_ready;
  assign last_beat = beat_fire && fill_beat_q;
  assign beat_full = !s1_req_q.scrub && &up_wdata.mask;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_q <= 1'b0;
    end else if (write_go || last_beat) begin
      fill_q <= write_go;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_line_q  <= '0;
      fill_merge_q <= 1'b0;
    end else if (write_go) begin
      fill_line_q  <= ing_dp_wr_line;
      fill_merge_q <= merge_go;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_beat_q <= 1'b0;
    end else if (beat_fire) begin
      fill_beat_q <= !fill_beat_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_full_q <= 1'b0;
    end else if (beat_fire && !fill_beat_q) begin
      fill_full_q <= beat_full;
    end
  end

  // The second beat can never fall in the decision cycle, so the fill registers hold the target.
  assign ing_txq_fill_done_valid = last_beat;
  assign ing_txq_fill_done_idx = fill_line_q;
  assign ing_txq_fill_done_full = fill_full_q && beat_full;

  // stage 1 completion
  assign s1_done = read_go || last_beat;

  // write responses
  logic wrsp_push;
  logic wrsp_full_unused;
  logic wrsp_empty_unused;
  logic [WrspCountWidth-1:0] wrsp_count_unused;

  assign wrsp_push = last_beat && !s1_req_q.scrub;

  lbn_fifo #(
      .WIDTH(TAG_W),
      .DEPTH(WrspDepth)
  ) u_wrsp_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (wrsp_push),
      .in_ready (wrsp_in_ready),
      .in_data  (s1_req_q.tag),
      .out_valid(up_wrsp_valid),
      .out_ready(up_wrsp_ready),
      .out_data (up_wrsp_tag),
      .full     (wrsp_full_unused),
      .empty    (wrsp_empty_unused),
      .count    (wrsp_count_unused)
  );

  // read-tag busy vector
  for (genvar tag = 0; tag < NUM_TAGS; tag++) begin : g_tag
    logic set;
    logic clear;

    assign set   = read_go && s1_req_q.tag == tag_t'(tag);
    assign clear = dp_ing_tag_free_valid && dp_ing_tag_free == tag_t'(tag);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        tag_busy_q[tag] <= 1'b0;
      end else if (set || clear) begin
        tag_busy_q[tag] <= set;
      end
    end
  end

  // protocol error, once per held request
  logic proto_hold;
  logic proto_logged_q;
  logic proto_err_q;
  tag_t proto_tag_q;

  assign proto_hold = hz_valid && !s1_req_q.write && tag_busy_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      proto_logged_q <= 1'b0;
    end else if (s1_load || proto_hold) begin
      proto_logged_q <= !s1_load;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      proto_err_q <= 1'b0;
    end else begin
      proto_err_q <= proto_hold && !proto_logged_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      proto_tag_q <= '0;
    end else if (proto_hold && !proto_logged_q) begin
      proto_tag_q <= s1_req_q.tag;
    end
  end

  assign ing_crg_proto_err = proto_err_q;
  assign ing_crg_proto_tag = proto_tag_q;

  // forwarded reads
  rd_done_t fwd_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fwd_valid_q <= 1'b0;
    end else if (fwd_go || dp_ing_fwd_ready) begin
      fwd_valid_q <= fwd_go;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fwd_q <= '0;
    end else if (fwd_go) begin
      fwd_q.tag       <= s1_req_q.tag;
      fwd_q.from_wbuf <= 1'b1;
      fwd_q.line      <= hz_match_line;
    end
  end

  assign ing_dp_fwd_valid = fwd_valid_q;
  assign ing_dp_fwd = fwd_q;

  // line release: a line frees once it has drained and its last pin is gone, in either order
  logic [WB_LINES-1:0] drained_q;
  logic [WB_LINES-1:0] drained_now;
  logic [WB_LINES-1:0] line_release;
  logic [WB_LINES-1:0] line_alloc;

  always_comb begin
    for (int unsigned line = 0; line < WB_LINES; line++) begin
      drained_now[line] = dp_ing_drained_valid && dp_ing_drained_line == wbidx_t'(line);
      line_alloc[line] = alloc_go && new_line == wbidx_t'(line);
      line_release[line] = !line_free_q[line] && (drained_now[line] || drained_q[line])
          && hz_unpinned[line];
    end
  end

  for (genvar line = 0; line < WB_LINES; line++) begin : g_line
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        drained_q[line] <= 1'b0;
      end else if (drained_now[line] || line_release[line]) begin
        drained_q[line] <= !line_release[line];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        line_free_q[line] <= 1'b1;
      end else if (line_alloc[line] || line_release[line]) begin
        line_free_q[line] <= line_release[line];
      end
    end
  end

  // credits
  logic drain_credit;
  logic unpin_credit;
  logic merge_credit;
  logic [1:0] rd_credit_q;
  logic [1:0] wr_credit_q;

  assign drain_credit = dp_ing_drained_valid && dp_ing_drained_line != ScrubLine
      && line_release[dp_ing_drained_line];
  assign unpin_credit = dp_ing_unpin_valid && dp_ing_unpin_line != ScrubLine
      && line_release[dp_ing_unpin_line]
      && !(dp_ing_drained_valid && dp_ing_drained_line == dp_ing_unpin_line);
  assign merge_credit = merge_go && !s1_req_q.scrub;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_credit_q <= '0;
      wr_credit_q <= '0;
    end else begin
      rd_credit_q <= 2'(txq_ing_rd_free) + 2'(fwd_go);
      wr_credit_q <= 2'(drain_credit) + 2'(unpin_credit) + 2'(merge_credit);
    end
  end

  assign up_rd_credit = rd_credit_q;
  assign up_wr_credit = wr_credit_q;

  assign ing_mnt_busy = skid_valid_q || s1_valid_q || fwd_valid_q;

endmodule
