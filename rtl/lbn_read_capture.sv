module lbn_read_capture
  import lbn_pkg::*;
#(
    parameter bit ECC_EN = 1'b1,
    localparam int unsigned WordAddressWidth = WB_IDX_W + 1,
    localparam int unsigned BufferAddressWidth = TAG_W + 1
) (
    input logic       clk,
    input logic       rst_n,
    input logic [7:0] t_rl,
    input logic [7:0] rd_timeout,
    input logic [4:0] dfi_t_rdlat_max,
    input logic       mnt_dp_rd_restart,

    // issued reads and dfi read data
    input logic      bke_dp_rd_start_valid,
    input rd_issue_t bke_dp_rd_start,
    input logic      dfi_rddata_valid,
    input beat_t     dfi_rddata,
    input ecc_beat_t dfi_rddata_ecc,

    // read buffer and completions
    output logic                              buffer_write_valid,
    output logic     [BufferAddressWidth-1:0] buffer_write_address,
    output beat_t                             buffer_write_data,
    output logic                              done_valid,
    output rd_done_t                          done,
    output logic                              buffer_write_soon,

    // rmw merge into the write buffer
    output logic                          merge_mask_read_valid,
    output logic   [WordAddressWidth-1:0] merge_mask_read_address,
    input  bmask_t                        mask_read_data,
    output logic                          merge_write_reserve,
    output logic                          merge_write_valid,
    output logic   [WordAddressWidth-1:0] merge_write_address,
    output beat_t                         merge_write_data,
    output bmask_t                        merge_write_enable,
    output logic   [  WORDS_PER_BEAT-1:0] merge_write_poison,

    // bank engine
    output logic  dp_bke_rmw_done_valid,
    output bank_t dp_bke_rmw_done_bank,
    output logic  dp_bke_rd_block,

    // scrub results
    output logic       scrub_result_valid,
    output logic       scrub_result_single,
    output line_addr_t scrub_result_addr,

    // logs and status
    output logic       dp_crg_ecc_sbe,
    output logic       dp_crg_ecc_dbe,
    output line_addr_t dp_crg_ecc_addr,
    output logic       dp_crg_rd_fault,
    output logic       dp_crg_rd_beat,
    output logic       capture_busy
);

  localparam int unsigned TimeWidth = 10;
  localparam int unsigned IssuedDepth = 32;

  typedef logic [TimeWidth-1:0] time_t;

  // The write line of an rmw and the linked line of a read share one field.
  typedef struct packed {
    txn_kind_e  kind;
    line_addr_t addr;
    tag_t       tag;
    wbidx_t     line;
    logic       link_valid;
    time_t      earliest;
  } issued_t;

  typedef struct packed {
    txn_kind_e kind;
    tag_t      tag;
    wbidx_t    line;
    logic      link_valid;
  } received_t;

  typedef enum logic [1:0] {
    FAULT_RUN   = 2'd0,
    FAULT_WAIT  = 2'd1,
    FAULT_FLUSH = 2'd2
  } fault_state_e;

  // cycle count, read latency by start slot and return window
  time_t       now_q;
  time_t       latency_p0_q;
  time_t       latency_p1_q;
  logic  [7:0] timeout_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_q <= '0;
    end else begin
      now_q <= now_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      latency_p0_q <= '0;
      latency_p1_q <= '0;
      timeout_q    <= '0;
    end else begin
      timeout_q    <= rd_timeout;
      latency_p0_q <= time_t'((TimeWidth'(t_rl) + 10'd3) >> 1) + 1'b1;
      latency_p1_q <= time_t'((TimeWidth'(t_rl) + 10'd4) >> 1) + 1'b1;
    end
  end

  // issued-read fifo
  logic    issued_in_ready;
  logic    head_valid;
  issued_t head;
  logic    next_valid;
  issued_t next;
  logic    head_pop;
  logic    issued_empty;
  logic [$clog2(IssuedDepth+1):0] issued_count;
  issued_t issued_entry;

  always_comb begin
    issued_entry.kind = bke_dp_rd_start.kind;
    issued_entry.addr = bke_dp_rd_start.addr;
    issued_entry.tag = bke_dp_rd_start.tag;
    issued_entry.line = bke_dp_rd_start.kind == TXN_RMW ? bke_dp_rd_start.wr_line
                                                          : bke_dp_rd_start.link_idx;
    issued_entry.link_valid = bke_dp_rd_start.link_valid;
    issued_entry.earliest = now_q + (bke_dp_rd_start.start_p1 ? latency_p1_q : latency_p0_q);
  end

  lbn_ram_fifo #(
      .WIDTH($bits(issued_t)),
      .DEPTH(IssuedDepth)
  ) u_issued_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (bke_dp_rd_start_valid),
      .in_ready  (issued_in_ready),
      .in_data   (issued_entry),
      .out_valid (head_valid),
      .out_ready (head_pop),
      .out_data  (head),
      .next_valid(next_valid),
      .next_data (next),
      .empty     (issued_empty),
      .count     (issued_count)
  );

  // The first line after reset or a fault may come back up to rd_timeout cycles after its
  // expected cycle. Its offset is kept, and every later line must match it exactly, so a beat lost
  // inside a stream of lines shows at once instead of shifting the lines behind it.
  logic        offset_valid_q;
  logic  [7:0] offset_q;
  logic  [7:0] window_start;
  logic  [7:0] window_width;
  time_t       since_earliest;
  time_t       position;

  assign window_start = offset_valid_q ? offset_q : '0;
  assign window_width = offset_valid_q ? '0 : timeout_q;
  assign since_earliest = now_q - head.earliest;
  assign position = since_earliest - time_t'(window_start);

  // arrival checks
  fault_state_e state_q;
  logic         head_beat_q;
  logic         early;
  logic         late;
  logic         running;
  logic         stray;
  logic         stray_idle;
  logic         stray_early;
  logic         missing;
  logic         overdue;
  logic         fault;
  logic         accept;
  logic         inject;
  logic         arrive;
  logic         probe_q;
  logic         settle_q;
  logic         stray_settle;
  logic         settle_fault;

  // The position stays within half the counter range while a line is outstanding.
  assign early = position[TimeWidth-1];
  assign late = !position[TimeWidth-1] && position > time_t'(window_width);
  assign running = state_q == FAULT_RUN;

  // The first line after reset or a fault stays at the head for one cycle after its beat 1, and a
  // beat in that cycle is a fault at that line. A stray beat just ahead of the line would
  // otherwise pass for its beat 0 inside the window.
  assign stray_idle = dfi_rddata_valid && !head_valid;
  assign stray_early = dfi_rddata_valid && head_valid && !head_beat_q && !settle_q && early;
  assign stray_settle = dfi_rddata_valid && settle_q;
  assign stray = stray_idle || stray_early || stray_settle;
  assign missing = head_beat_q && !dfi_rddata_valid;
  assign overdue = head_valid && !head_beat_q && !settle_q && late;
  assign fault = running && (stray || missing || overdue);
  assign settle_fault = stray_settle;
  assign accept = running && dfi_rddata_valid && !fault;
  assign inject = state_q == FAULT_FLUSH && head_valid;
  assign arrive = accept || inject;
  assign head_pop = (arrive && head_beat_q && !probe_q) || (settle_q && !dfi_rddata_valid);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_beat_q <= 1'b0;
    end else if (arrive) begin
      head_beat_q <= !head_beat_q;
    end else if (fault && probe_q) begin
      head_beat_q <= 1'b0;
    end
  end

  logic offset_learn;

  assign offset_learn = accept && !head_beat_q && !offset_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offset_valid_q <= 1'b0;
      offset_q <= '0;
    end else if (fault || mnt_dp_rd_restart) begin
      offset_valid_q <= 1'b0;
    end else if (offset_learn) begin
      offset_valid_q <= 1'b1;
      offset_q <= since_earliest[7:0];
    end
  end

  // The first line is the only one out until it has settled. A line right behind it would make a
  // lost beat 0 look like a line that came one cycle late.
  logic probe_block;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      probe_q <= 1'b0;
    end else if (fault || settle_q) begin
      probe_q <= 1'b0;
    end else if (running && bke_dp_rd_start_valid && !offset_valid_q) begin
      probe_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_q <= 1'b0;
    end else begin
      settle_q <= accept && head_beat_q && probe_q;
    end
  end

  assign probe_block = probe_q || (!offset_valid_q && bke_dp_rd_start_valid);

  // cycles until no beat of an issued line can still arrive
  localparam int unsigned QuietWidth = 9;

  logic [QuietWidth-1:0] quiet_count_q;
  logic [QuietWidth-1:0] quiet_load;
  logic [QuietWidth-1:0] quiet_left;

  assign quiet_load = QuietWidth'(bke_dp_rd_start.start_p1 ? latency_p1_q : latency_p0_q)
      + QuietWidth'(window_start)
      + QuietWidth'(window_width) + QuietWidth'(2);
  assign quiet_left = quiet_count_q - QuietWidth'(quiet_count_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiet_count_q <= '0;
    end else if (bke_dp_rd_start_valid && quiet_load > quiet_left) begin
      quiet_count_q <= quiet_load;
    end else begin
      quiet_count_q <= quiet_left;
    end
  end

  // fault recovery
  // Every line of the fault is completed only once none of its beats can still come, so a late
  // beat is dropped in the wait and never taken for a line issued after the recovery.
  logic [4:0] wait_count_q;
  logic       fault_done;
  logic       rd_fault_q;

  assign fault_done = state_q == FAULT_FLUSH && issued_empty;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= FAULT_RUN;
    end else begin
      case (state_q)
        FAULT_RUN:   if (fault) state_q <= FAULT_WAIT;
        FAULT_WAIT:
        if (wait_count_q == '0 && quiet_count_q == '0 && !bke_dp_rd_start_valid) begin
          state_q <= FAULT_FLUSH;
        end
        FAULT_FLUSH: if (issued_empty) state_q <= FAULT_RUN;
        default:     state_q <= FAULT_RUN;
      endcase
    end
  end

  // A RD that slipped out while the block was rising restarts the wait.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_count_q <= '0;
    end else if (fault || (state_q == FAULT_WAIT && bke_dp_rd_start_valid)) begin
      wait_count_q <= dfi_t_rdlat_max;
    end else if (state_q == FAULT_WAIT && wait_count_q != '0) begin
      wait_count_q <= wait_count_q - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_fault_q <= 1'b0;
    end else begin
      rd_fault_q <= fault_done;
    end
  end

  // A phy far later than RL has more lines out than the fifo holds. Lines start at least two
  // cycles apart, so the registered ready is early enough.
  assign dp_bke_rd_block = !running || probe_block || (!issued_in_ready && !issued_empty);
  assign dp_crg_rd_fault = rd_fault_q;

  // The read buffer and the rmw merge are written in the arrival cycle, so the merge mask is read
  // a cycle ahead and copies into the read buffer stay clear of that cycle. The target is the
  // beat that may arrive next: beat 1 after beat 0, the next entry after beat 1, and otherwise
  // beat 0 of the head once it can no longer be early. During recovery every cycle counts.
  logic      target_next;
  logic      target_valid;
  txn_kind_e target_kind;
  wbidx_t    target_line;
  logic      target_beat;
  logic      target_near;

  assign target_near = !position[TimeWidth-1] || &position;
  assign target_next = arrive && head_beat_q;
  assign target_valid = target_next ? next_valid
      : head_valid && (!running || arrive || head_beat_q || target_near);
  assign target_kind = target_next ? next.kind : head.kind;
  assign target_line = target_next ? next.line : head.line;
  assign target_beat = !target_next && (head_beat_q ^ arrive);

  assign merge_mask_read_valid = ECC_EN && target_valid && target_kind == TXN_RMW;
  assign merge_mask_read_address = {target_line, target_beat};

  // Copies take the wider test without the arrival itself, which keeps the arrival checks off
  // the write-buffer read enable.
  assign buffer_write_soon = !running
      || (head_valid && head.kind == TXN_READ && (head_beat_q || target_near))
      || (head_beat_q && next_valid && next.kind == TXN_READ);

  // write port held for the merge
  logic merge_reserve_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      merge_reserve_q <= 1'b0;
    end else begin
      merge_reserve_q <= merge_mask_read_valid;
    end
  end

  assign merge_write_reserve = merge_reserve_q;

  // decode straight from the dfi
  beat_t                      corrected_data;
  logic  [WORDS_PER_BEAT-1:0] word_single;
  logic  [WORDS_PER_BEAT-1:0] word_double;

  if (ECC_EN) begin : g_decode
    logic [WORDS_PER_BEAT-1:0] decoded_single;
    logic [WORDS_PER_BEAT-1:0] decoded_double;

    for (genvar word = 0; word < WORDS_PER_BEAT; word++) begin : g_word
      lbn_ecc_dec u_dec (
          .data          (dfi_rddata[WORD_W*word+:WORD_W]),
          .check         (dfi_rddata_ecc[CHECK_W*word+:CHECK_W]),
          .corrected_data(corrected_data[WORD_W*word+:WORD_W]),
          .single_error  (decoded_single[word]),
          .double_error  (decoded_double[word])
      );
    end

    // an injected beat counts as uncorrectable in every word
    assign word_single = inject ? '0 : decoded_single;
    assign word_double = inject ? '1 : decoded_double;
  end else begin : g_no_decode
    logic unused_ecc;

    assign unused_ecc = ^dfi_rddata_ecc;
    assign corrected_data = dfi_rddata;
    assign word_single = '0;
    assign word_double = {WORDS_PER_BEAT{inject}};
  end

  // beat results, a cycle after arrival
  logic      rx_valid_q;
  logic      rx_beat_q;
  logic      rx_fault_q;
  logic      rx_single_q;
  logic      rx_double_q;
  received_t rx_issue_q;
  logic      rd_beat_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_valid_q <= 1'b0;
      rd_beat_q  <= 1'b0;
    end else begin
      rx_valid_q <= arrive;
      rd_beat_q  <= dfi_rddata_valid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_beat_q   <= 1'b0;
      rx_fault_q  <= 1'b0;
      rx_single_q <= 1'b0;
      rx_double_q <= 1'b0;
      rx_issue_q  <= '0;
    end else if (arrive) begin
      rx_beat_q <= head_beat_q;
      rx_fault_q <= inject;
      rx_single_q <= |word_single;
      rx_double_q <= |word_double;
      rx_issue_q <= '{
          kind: head.kind,
          tag: head.tag,
          line: head.line,
          link_valid: head.link_valid
      };
    end
  end

  assign dp_crg_rd_beat = rd_beat_q;

  // line status over both beats
  logic line_single_q;
  logic line_double_q;
  logic line_fault_q;
  logic line_end;
  logic total_single;
  logic total_double;
  logic total_fault;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_single_q <= 1'b0;
      line_double_q <= 1'b0;
      line_fault_q  <= 1'b0;
    end else if (rx_valid_q && !rx_beat_q) begin
      line_single_q <= rx_single_q;
      line_double_q <= rx_double_q;
      line_fault_q  <= rx_fault_q;
    end
  end

  assign line_end = rx_valid_q && rx_beat_q;
  assign total_single = line_single_q || rx_single_q;
  assign total_double = line_double_q || rx_double_q;
  assign total_fault = line_fault_q || rx_fault_q;

  // dispatch by kind
  logic is_rmw;
  logic is_scrub;

  assign is_rmw = ECC_EN && rx_issue_q.kind == TXN_RMW;
  assign is_scrub = ECC_EN && rx_issue_q.kind == TXN_SCRUB;

  assign buffer_write_valid = arrive && head.kind == TXN_READ;
  assign buffer_write_address = {head.tag, head_beat_q};
  assign buffer_write_data = corrected_data;

  assign done_valid = line_end && rx_issue_q.kind == TXN_READ && !settle_fault;

  always_comb begin
    done            = '0;
    done.tag        = rx_issue_q.tag;
    done.from_wbuf  = 1'b0;
    done.link_valid = rx_issue_q.link_valid;
    done.line       = rx_issue_q.line;
    done.error      = total_double;
  end

  // A merged word that the write does not fully cover and that had an uncorrectable error is
  // written back poisoned.
  assign merge_write_valid = ECC_EN && arrive && head.kind == TXN_RMW;
  assign merge_write_address = {head.line, head_beat_q};
  assign merge_write_data = corrected_data;
  assign merge_write_enable = ~mask_read_data;

  always_comb begin
    for (int unsigned word = 0; word < WORDS_PER_BEAT; word++) begin
      merge_write_poison[word] = word_double[word] && !(&mask_read_data[8*word+:8]);
    end
  end

  // line results
  // The address is taken from the fifo head with beat 1, a cycle ahead of the other results, and
  // holds through them because the next line's beat 1 comes two cycles later at the earliest.
  logic       rmw_done_q;
  logic       scrub_result_q;
  logic       scrub_single_q;
  logic       log_single_q;
  logic       log_double_q;
  line_addr_t result_addr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rmw_done_q     <= 1'b0;
      scrub_result_q <= 1'b0;
      log_single_q   <= 1'b0;
      log_double_q   <= 1'b0;
    end else begin
      rmw_done_q     <= line_end && is_rmw && !settle_fault;
      scrub_result_q <= line_end && is_scrub && !total_fault && !settle_fault;
      log_single_q   <= line_end && !total_fault && !settle_fault && total_single;
      log_double_q   <= line_end && !total_fault && !settle_fault && total_double;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_single_q <= 1'b0;
    end else if (line_end) begin
      scrub_single_q <= total_single;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_addr_q <= '0;
    end else if (head_pop) begin
      result_addr_q <= head.addr;
    end
  end

  assign dp_bke_rmw_done_valid = rmw_done_q;
  assign dp_bke_rmw_done_bank = result_addr_q.bank;
  assign scrub_result_valid = scrub_result_q;
  assign scrub_result_single = scrub_single_q;
  assign scrub_result_addr = result_addr_q;
  assign dp_crg_ecc_sbe = log_single_q;
  assign dp_crg_ecc_dbe = log_double_q;
  assign dp_crg_ecc_addr = result_addr_q;

  assign capture_busy = !issued_empty || rx_valid_q || dp_bke_rd_block;

  logic unused_capture;
  assign unused_capture = ^{issued_count, next};

endmodule
