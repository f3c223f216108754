module tb;
  import lbn_pkg::*;
  import ingress_ref::*;

  localparam int LineCount = WB_LINES;
  localparam int ScrubLine = WB_SCRUB_LINE;
  localparam int Watchdog = 3000;
  // row signature width of the queues' default build
  localparam int SigWidth = 2;

  // clock
  logic clk;

  initial clk = 1'b0;
  always #1ns clk = ~clk;

  // ports
  logic                      rst_n;
  logic                      up_req_valid;
  logic                      up_req_ready;
  up_req_t                   up_req;
  logic                      up_wdata_valid;
  logic                      up_wdata_ready;
  up_wdata_t                 up_wdata;
  logic                      up_wrsp_valid;
  logic                      up_wrsp_ready;
  tag_t                      up_wrsp_tag;
  logic       [         1:0] up_rd_credit;
  logic       [         1:0] up_wr_credit;
  logic                      mnt_ing_busy;
  logic                      ing_mnt_busy;
  line_addr_t                ing_txq_lookup_s1;
  logic                      ing_txq_lookup_write_s1;
  logic       [RQ_DEPTH-1:0] txq_ing_rd_match_s1;
  logic       [WQ_DEPTH-1:0] txq_ing_wr_match_s1;
  logic                      txq_ing_wr_dep_valid_s1;
  wbidx_t                    txq_ing_wr_dep_idx_s1;
  logic                      txq_ing_wr_full_s1;
  logic                      txq_ing_wr_granted_s1;
  logic                      txq_ing_rd_space;
  logic                      txq_ing_rd_free;
  logic                      ing_txq_ins_valid_s1;
  txq_ins_t                  ing_txq_ins_s1;
  logic                      ing_txq_fill_set_valid;
  wbidx_t                    ing_txq_fill_set_idx;
  logic                      ing_txq_fill_done_valid;
  wbidx_t                    ing_txq_fill_done_idx;
  logic                      ing_txq_fill_done_full;
  logic                      ing_dp_wr_valid;
  logic                      dp_ing_wr_ready;
  wbidx_t                    ing_dp_wr_line;
  logic                      ing_dp_wr_beat;
  beat_t                     ing_dp_wr_data;
  bmask_t                    ing_dp_wr_mask;
  logic                      ing_dp_wr_merge;
  logic                      ing_dp_fwd_valid;
  logic                      dp_ing_fwd_ready;
  rd_done_t                  ing_dp_fwd;
  logic                      dp_ing_tag_free_valid;
  tag_t                      dp_ing_tag_free;
  logic                      dp_ing_unpin_valid;
  wbidx_t                    dp_ing_unpin_line;
  logic                      dp_ing_drained_valid;
  wbidx_t                    dp_ing_drained_line;
  logic                      dp_ing_scrub_valid;
  logic                      ing_dp_scrub_ready;
  line_addr_t                dp_ing_scrub_addr;
  logic                      ing_crg_proto_err;
  tag_t                      ing_crg_proto_tag;

  lbn_ingress #(
      .ECC_EN(1'b1)
  ) dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .up_req_valid           (up_req_valid),
      .up_req_ready           (up_req_ready),
      .up_req                 (up_req),
      .up_wdata_valid         (up_wdata_valid),
      .up_wdata_ready         (up_wdata_ready),
      .up_wdata               (up_wdata),
      .up_wrsp_valid          (up_wrsp_valid),
      .up_wrsp_ready          (up_wrsp_ready),
      .up_wrsp_tag            (up_wrsp_tag),
      .up_rd_credit           (up_rd_credit),
      .up_wr_credit           (up_wr_credit),
      .mnt_ing_busy           (mnt_ing_busy),
      .ing_mnt_busy           (ing_mnt_busy),
      .ing_txq_lookup_s1      (ing_txq_lookup_s1),
      .ing_txq_lookup_write_s1(ing_txq_lookup_write_s1),
      .txq_ing_rd_match_s1    (txq_ing_rd_match_s1),
      .txq_ing_wr_match_s1    (txq_ing_wr_match_s1),
      .txq_ing_wr_dep_valid_s1(txq_ing_wr_dep_valid_s1),
      .txq_ing_wr_dep_idx_s1  (txq_ing_wr_dep_idx_s1),
      .txq_ing_wr_full_s1     (txq_ing_wr_full_s1),
      .txq_ing_wr_granted_s1  (txq_ing_wr_granted_s1),
      .txq_ing_rd_space       (txq_ing_rd_space),
      .txq_ing_rd_free        (txq_ing_rd_free),
      .ing_txq_ins_valid_s1   (ing_txq_ins_valid_s1),
      .ing_txq_ins_s1         (ing_txq_ins_s1),
      .ing_txq_fill_set_valid (ing_txq_fill_set_valid),
      .ing_txq_fill_set_idx   (ing_txq_fill_set_idx),
      .ing_txq_fill_done_valid(ing_txq_fill_done_valid),
      .ing_txq_fill_done_idx  (ing_txq_fill_done_idx),
      .ing_txq_fill_done_full (ing_txq_fill_done_full),
      .ing_dp_wr_valid        (ing_dp_wr_valid),
      .dp_ing_wr_ready        (dp_ing_wr_ready),
      .ing_dp_wr_line         (ing_dp_wr_line),
      .ing_dp_wr_beat         (ing_dp_wr_beat),
      .ing_dp_wr_data         (ing_dp_wr_data),
      .ing_dp_wr_mask         (ing_dp_wr_mask),
      .ing_dp_wr_merge        (ing_dp_wr_merge),
      .ing_dp_fwd_valid       (ing_dp_fwd_valid),
      .dp_ing_fwd_ready       (dp_ing_fwd_ready),
      .ing_dp_fwd             (ing_dp_fwd),
      .dp_ing_tag_free_valid  (dp_ing_tag_free_valid),
      .dp_ing_tag_free        (dp_ing_tag_free),
      .dp_ing_unpin_valid     (dp_ing_unpin_valid),
      .dp_ing_unpin_line      (dp_ing_unpin_line),
      .dp_ing_drained_valid   (dp_ing_drained_valid),
      .dp_ing_drained_line    (dp_ing_drained_line),
      .dp_ing_scrub_valid     (dp_ing_scrub_valid),
      .ing_dp_scrub_ready     (ing_dp_scrub_ready),
      .dp_ing_scrub_addr      (dp_ing_scrub_addr),
      .ing_crg_proto_err      (ing_crg_proto_err),
      .ing_crg_proto_tag      (ing_crg_proto_tag)
  );

  // requests as the upstream and the scrubber issue them
  typedef struct {
    int         id;
    bit         write;
    bit         critical;
    bit         scrub;
    line_addr_t addr;
    tag_t       tag;
    bmask_t     mask[2];
    beat_t      data[2];
  } request_t;

  typedef struct {
    int         id;
    hz_action_e action;
    int         line;
    int         cycle;
  } decision_t;

  // stand-in for the transaction queues
  typedef struct {
    bit         valid;
    line_addr_t addr;
    tag_t       tag;
    bit         link_valid;
    wbidx_t     link;
  } read_entry_t;

  typedef struct {
    bit         valid;
    line_addr_t addr;
    bit         newest;
    bit         fill;
    bit         full;
    bit         dep_valid;
    wbidx_t     dep;
  } write_entry_t;

  // reads waiting to be returned by the datapath stand-in
  typedef struct {
    tag_t   tag;
    bit     pinned;
    wbidx_t line;
  } return_t;

  read_entry_t read_queue[RQ_DEPTH];
  write_entry_t write_queue[WQ_DEPTH];
  int read_limit;
  int drain_list[$];
  return_t return_list[$];

  // upstream and scrubber
  request_t send_list[$];
  request_t beat_list[$];
  int beat_next;
  line_addr_t scrub_list[$];
  request_t pending_list[$];
  int next_id;
  int read_credits;
  int write_credits;
  bit tag_out[NUM_TAGS];

  // write being filled
  bit fill_busy;
  request_t fill_request;
  int fill_line;
  bit fill_merge;
  int fill_beats;

  // reference state
  int ref_pins[LineCount];
  bit ref_tag_busy[NUM_TAGS];
  bit ref_alloc[LineCount];
  bit ref_drained[LineCount];
  bmask_t ref_mask[LineCount][2];
  bmask_t buffer_mask[LineCount][2];
  int ref_wrsp_count;
  tag_t wrsp_expect[$];
  rd_done_t forward_expect[$];
  int expect_rd_credit;
  int expect_wr_credit;
  bit expect_proto;
  tag_t expect_proto_tag;
  bit head_logged;
  decision_t decision_log[$];
  int credit_log[$];
  int proto_log[$];

  // knobs in percent
  int p_request;
  int p_wdata;
  int p_grant_read;
  int p_grant_write;
  int p_write_cancel;
  int p_drain;
  int p_return;
  int p_wr_ready;
  int p_fwd_ready;
  int p_wrsp_ready;
  int p_busy_start;
  int p_busy_stop;

  // directed events
  int force_grant_read[$];
  int force_grant_write[$];
  int force_drain[$];
  tag_t force_return[$];
  bit inject_armed;
  line_addr_t inject_addr;
  int inject_drain;
  int inject_return;
  int inject_grant_read;
  int inject_push_write;
  bit inject_push_cancel;
  int inject_cycle;

  // cycle choices made in the drive phase. A write picked in one cycle
  // (grant_write_line) is in its push cycle in the next (push_write_line),
  // where a push_cancel stands for the guard refusing it.
  int grant_read_slot;
  int grant_write_line;
  int push_write_line;
  bit push_cancel;
  int drain_index;
  int return_index;

  int reset_cycles;
  request_t after_reset_list[$];
  bit first_cycle;
  bit request_taken;
  bit beat_taken;
  bit scrub_taken;
  int scrub_ids[$];
  int scrub_checked;
  int read_credit_pairs;
  int cancelled_grants;
  int refused_pushes;
  int granted_holds;

  int errors;
  int checks;
  int cycle;
  int idle_cycles;
  bit env_enable;

  task automatic fail(input string message);
    errors++;
    $display("ERROR: cycle %0d: %s", cycle, message);
    if (errors >= 20) $fatal(1, "FAIL: too many errors");
  endtask

  function automatic bit chance(int percent);
    return ($urandom % 100) < percent;
  endfunction

  function automatic beat_t random_beat();
    beat_t value;
    for (int word = 0; word < BEAT_W / 32; word++) value[word*32+:32] = $urandom;
    return value;
  endfunction

  function automatic bmask_t random_mask(int full_percent);
    bmask_t value;
    if (chance(full_percent)) return '1;
    value = {$urandom, $urandom};
    if (value == '1) value[0] = 1'b0;
    return value;
  endfunction

  // environment reset
  function automatic void clear_environment();
    foreach (read_queue[slot]) read_queue[slot] = '{default: '0};
    foreach (write_queue[line]) write_queue[line] = '{default: '0};
    drain_list.delete();
    return_list.delete();
    send_list.delete();
    beat_list.delete();
    scrub_list.delete();
    pending_list.delete();
    beat_next = 0;
    read_credits = UP_RD_CREDITS;
    write_credits = UP_WR_CREDITS;
    foreach (tag_out[tag]) tag_out[tag] = 1'b0;
    fill_busy  = 1'b0;
    fill_beats = 0;
    foreach (ref_pins[line]) begin
      ref_pins[line] = 0;
      ref_alloc[line] = 1'b0;
      ref_drained[line] = 1'b0;
    end
    foreach (ref_tag_busy[tag]) ref_tag_busy[tag] = 1'b0;
    ref_wrsp_count = 0;
    wrsp_expect.delete();
    forward_expect.delete();
    expect_rd_credit = 0;
    expect_wr_credit = 0;
    expect_proto = 1'b0;
    head_logged = 1'b0;
    force_grant_read.delete();
    force_grant_write.delete();
    force_drain.delete();
    force_return.delete();
    inject_armed = 1'b0;
    idle_cycles = 0;
    push_write_line = -1;
    push_cancel = 1'b0;
  endfunction

  // request builders
  function automatic request_t make_read(line_addr_t addr, int tag);
    request_t request;
    request = '{default: '0};
    request.id = next_id++;
    request.critical = request.id % 3 == 1;
    request.addr = addr;
    request.tag = tag_t'(tag);
    return request;
  endfunction

  function automatic request_t make_write(line_addr_t addr, int tag, bmask_t mask0, bmask_t mask1);
    request_t request;
    request = '{default: '0};
    request.id = next_id++;
    request.write = 1'b1;
    request.critical = request.id % 3 == 2;
    request.addr = addr;
    request.tag = tag_t'(tag);
    request.mask[0] = mask0;
    request.mask[1] = mask1;
    request.data[0] = random_beat();
    request.data[1] = random_beat();
    return request;
  endfunction

  function automatic void send(request_t request);
    send_list.push_back(request);
    if (request.write) beat_list.push_back(request);
  endfunction

  // queue lookup of the stand-in
  function automatic int newest_write(line_addr_t addr);
    int found;
    found = -1;
    foreach (write_queue[line]) begin
      if (write_queue[line].valid && write_queue[line].newest && write_queue[line].addr == addr) begin
        if (found >= 0) $error("two newest writes for one line");
        found = line;
      end
    end
    return found;
  endfunction

  // The queues match reads on bank, column and the row signature, so a read
  // of another row can hold a write.
  function automatic bit read_matches(line_addr_t queued, line_addr_t addr);
    return queued.bank == addr.bank && queued.col == addr.col &&
        queued.row[SigWidth-1:0] == addr.row[SigWidth-1:0];
  endfunction

  function automatic bit read_queued(line_addr_t addr);
    foreach (read_queue[slot])
    if (read_queue[slot].valid && read_matches(read_queue[slot].addr, addr)) return 1'b1;
    return 1'b0;
  endfunction

  function automatic int read_count();
    int count;
    count = 0;
    foreach (read_queue[slot]) count += int'(read_queue[slot].valid);
    return count;
  endfunction

  function automatic bit read_eligible(int slot);
    return read_queue[slot].valid;
  endfunction

  function automatic bit write_eligible(int line);
    return write_queue[line].valid && !write_queue[line].fill && !write_queue[line].dep_valid
        && line != push_write_line;
  endfunction

  function automatic int pick_read_grant();
    int slots[$];
    foreach (read_queue[slot]) if (read_eligible(slot)) slots.push_back(slot);
    if (slots.size() == 0) return -1;
    return slots[$urandom%slots.size()];
  endfunction

  function automatic int pick_write_grant();
    int lines[$];
    foreach (write_queue[line]) if (write_eligible(line)) lines.push_back(line);
    if (lines.size() == 0) return -1;
    return lines[$urandom%lines.size()];
  endfunction

  function automatic int find_read_slot(line_addr_t addr);
    foreach (read_queue[slot])
    if (read_queue[slot].valid && read_queue[slot].addr == addr) return slot;
    return -1;
  endfunction

  function automatic int find_return(tag_t tag);
    foreach (return_list[index]) if (return_list[index].tag == tag) return index;
    return -1;
  endfunction

  // drive phase, mid-cycle after the falling edge
  task automatic drive();
    int match;

    // transfers taken at the last rising edge
    if (request_taken) up_req_valid = 1'b0;
    if (beat_taken) up_wdata_valid = 1'b0;
    if (scrub_taken) dp_ing_scrub_valid = 1'b0;
    request_taken = 1'b0;
    beat_taken = 1'b0;
    scrub_taken = 1'b0;

    // upstream request
    if (!up_req_valid) begin
      if (send_list.size() > 0 && (first_cycle || chance(p_request))) begin
        if (send_list[0].write ? write_credits > 0 : read_credits > 0) begin
          up_req_valid = 1'b1;
          up_req.write = send_list[0].write;
          up_req.critical = send_list[0].critical;
          up_req.addr = send_list[0].addr;
          up_req.tag = send_list[0].tag;
        end
      end
    end

    // write beats in request order
    if (!up_wdata_valid && beat_list.size() > 0 && chance(p_wdata)) begin
      up_wdata_valid = 1'b1;
      up_wdata.data  = beat_list[0].data[beat_next];
      up_wdata.mask  = beat_list[0].mask[beat_next];
    end

    // scrub correction
    if (!dp_ing_scrub_valid && scrub_list.size() > 0) begin
      dp_ing_scrub_valid = 1'b1;
      dp_ing_scrub_addr  = scrub_list[0];
    end

    // grants
    grant_read_slot = -1;
    grant_write_line = -1;
    push_cancel = push_write_line >= 0 && chance(p_write_cancel);
    if (force_grant_read.size() > 0) begin
      grant_read_slot = force_grant_read[0];
    end else if (force_grant_write.size() > 0 && write_eligible(force_grant_write[0])) begin
      grant_write_line = force_grant_write[0];
    end else if (chance(p_grant_read)) begin
      grant_read_slot = pick_read_grant();
    end else if (chance(p_grant_write)) begin
      grant_write_line = pick_write_grant();
    end

    // drains and read returns
    drain_index  = -1;
    return_index = -1;
    if (force_drain.size() > 0) begin
      foreach (drain_list[index]) if (drain_list[index] == force_drain[0]) drain_index = index;
    end else if (drain_list.size() > 0 && chance(p_drain)) begin
      drain_index = $urandom % drain_list.size();
    end
    if (force_return.size() > 0) begin
      return_index = find_return(force_return[0]);
    end else if (return_list.size() > 0 && chance(p_return)) begin
      return_index = $urandom % return_list.size();
    end

    // events injected in the cycle that decides a chosen line
    if (inject_armed && dut.s1_valid_q && !dut.fill_q && ing_txq_lookup_s1 == inject_addr) begin
      inject_armed = 1'b0;
      if (inject_drain >= 0)
        foreach (drain_list[index]) if (drain_list[index] == inject_drain) drain_index = index;
      if (inject_return >= 0) return_index = find_return(tag_t'(inject_return));
      if (inject_grant_read >= 0) begin
        grant_read_slot  = inject_grant_read;
        grant_write_line = -1;
      end
      if (inject_push_write >= 0) begin
        push_write_line = inject_push_write;
        push_cancel = inject_push_cancel;
        inject_cycle = cycle;
      end
    end

    txq_ing_rd_free = grant_read_slot >= 0;
    dp_ing_drained_valid = drain_index >= 0;
    dp_ing_drained_line = drain_index >= 0 ? wbidx_t'(drain_list[drain_index]) : '0;
    dp_ing_tag_free_valid = return_index >= 0;
    dp_ing_tag_free = return_index >= 0 ? return_list[return_index].tag : '0;
    dp_ing_unpin_valid = return_index >= 0 && return_list[return_index].pinned;
    dp_ing_unpin_line = return_index >= 0 ? return_list[return_index].line : '0;

    // readies
    dp_ing_wr_ready = chance(p_wr_ready);
    dp_ing_fwd_ready = chance(p_fwd_ready);
    up_wrsp_ready = chance(p_wrsp_ready);
    if (mnt_ing_busy) mnt_ing_busy = !chance(p_busy_stop);
    else mnt_ing_busy = chance(p_busy_start);

    // lookup answer from the stand-in
    foreach (read_queue[slot]) begin
      txq_ing_rd_match_s1[slot] = read_queue[slot].valid &&
          read_matches(read_queue[slot].addr, ing_txq_lookup_s1);
    end
    match = newest_write(ing_txq_lookup_s1);
    txq_ing_wr_match_s1 = '0;
    txq_ing_wr_dep_valid_s1 = 1'b0;
    txq_ing_wr_dep_idx_s1 = '0;
    txq_ing_wr_full_s1 = 1'b0;
    txq_ing_wr_granted_s1 = match >= 0 && match == push_write_line;
    if (match >= 0) begin
      txq_ing_wr_match_s1[match] = 1'b1;
      txq_ing_wr_dep_valid_s1 = write_queue[match].dep_valid;
      txq_ing_wr_dep_idx_s1 = write_queue[match].dep_valid ? write_queue[match].dep : '0;
      txq_ing_wr_full_s1 = write_queue[match].full;
    end
    txq_ing_rd_space = read_count() < read_limit;
  endtask

  // reference view of the request at the head
  function automatic view_t make_view(request_t request);
    view_t view;
    int match;
    match = newest_write(request.addr);
    view.write = request.write;
    view.scrub = request.scrub;
    view.tag_busy = ref_tag_busy[request.tag]
        && !(dp_ing_tag_free_valid && dp_ing_tag_free == request.tag);
    view.read_queued = read_queued(request.addr);
    view.write_found = match >= 0;
    view.write_granted = match >= 0 && match == push_write_line;
    view.write_line = match;
    view.write_full = match >= 0 && write_queue[match].full;
    view.write_pins = match >= 0 ? ref_pins[match] : 0;
    view.read_space = read_count() < read_limit;
    view.forward_space = !ing_dp_fwd_valid || dp_ing_fwd_ready;
    view.response_space = ref_wrsp_count < WrspSlots;
    view.line_available = 1'b0;
    if (request.scrub) view.line_available = !ref_alloc[ScrubLine];
    else
      for (int line = 0; line < ScrubLine; line++) if (!ref_alloc[line]) view.line_available = 1'b1;
    return view;
  endfunction

  // check one decision against the reference
  task automatic check_decision(output hz_action_e action, output int line);
    request_t head;
    view_t view;
    hz_action_e expected;

    action = HZ_HOLD;
    line   = -1;
    if (pending_list.size() == 0) begin
      fail("ingress holds a request the upstream never sent");
      return;
    end
    head = pending_list[0];
    if (ing_txq_lookup_s1 != head.addr)
      fail($sformatf("lookup %h, expected %h", ing_txq_lookup_s1, head.addr));
    if (ing_txq_lookup_write_s1 != (head.write || head.scrub))
      fail($sformatf(
           "write lookup flag %b for a %s", ing_txq_lookup_write_s1, head.write ? "write" : "read"
           ));
    view = make_view(head);
    expected = decide(view);
    action = dut.hz_action;
    if (view.write_granted) granted_holds++;
    checks++;
    if (action != expected) begin
      fail($sformatf("request %0d: action %s, expected %s", head.id, action.name(), expected.name()
           ));
      return;
    end
    line = view.write_line;

    // what the action puts on the ports
    case (expected)
      HZ_READ_NEW, HZ_READ_LINK: begin
        if (!ing_txq_ins_valid_s1 || ing_txq_fill_set_valid) fail("read insert missing");
        if (ing_txq_ins_s1.write || ing_txq_ins_s1.scrub || ing_txq_ins_s1.addr != head.addr
            || ing_txq_ins_s1.tag != head.tag)
          fail("read insert fields");
        if (ing_txq_ins_s1.link_valid != (expected == HZ_READ_LINK)) fail("read link flag");
        if (ing_txq_ins_s1.critical != head.critical) fail("read class");
        if (expected == HZ_READ_LINK) begin
          if (ing_txq_ins_s1.link_idx != wbidx_t'(line)) fail("link index");
          if (ing_txq_ins_s1.dep_valid != write_queue[line].dep_valid
              || (write_queue[line].dep_valid && ing_txq_ins_s1.dep_idx != write_queue[line].dep)) begin
            fail("linked read does not inherit the write's dependency");
          end
        end else if (ing_txq_ins_s1.dep_valid) begin
          fail("plain read with a dependency");
        end
      end
      HZ_READ_FWD: begin
        if (ing_txq_ins_valid_s1 || ing_txq_fill_set_valid) fail("forwarded read inserted");
      end
      HZ_WRITE_NEW: begin
        if (!ing_txq_ins_valid_s1 || ing_txq_fill_set_valid) fail("write insert missing");
        if (!ing_txq_ins_s1.write || ing_txq_ins_s1.scrub != head.scrub
            || ing_txq_ins_s1.addr != head.addr || ing_txq_ins_s1.link_valid) begin
          fail("write insert fields");
        end
        if (ing_txq_ins_s1.critical) fail("write inserted with the critical class");
        if (ing_txq_ins_s1.dep_valid != view.write_found
            || (view.write_found && ing_txq_ins_s1.dep_idx != wbidx_t'(line))) begin
          fail("write dependency");
        end
        if (head.scrub && ing_txq_ins_s1.wr_line != wbidx_t'(ScrubLine))
          fail("scrub correction off line 31");
        if (!head.scrub && int'(ing_txq_ins_s1.wr_line) == ScrubLine)
          fail("upstream write on line 31");
        if (ref_alloc[ing_txq_ins_s1.wr_line])
          fail($sformatf("line %0d allocated twice", ing_txq_ins_s1.wr_line));
        if (write_queue[ing_txq_ins_s1.wr_line].valid) fail("write entry in use");
        line = int'(ing_txq_ins_s1.wr_line);
      end
      HZ_WRITE_MERGE: begin
        if (ing_txq_ins_valid_s1 || !ing_txq_fill_set_valid) fail("coalesce without fill set");
        if (ing_txq_fill_set_idx != wbidx_t'(line)) fail("coalesce target");
      end
      default: begin
        if (ing_txq_ins_valid_s1 || ing_txq_fill_set_valid) fail("held request inserted");
      end
    endcase

    // protocol error once per held request
    if (!head.write && view.tag_busy && !head_logged) begin
      head_logged = 1'b1;
      expect_proto = 1'b1;
      expect_proto_tag = head.tag;
    end
  endtask

  // observe phase, just before the rising edge
  task automatic observe();
    hz_action_e action;
    int line;
    int wr_credit;
    int rd_credit;
    int slot;
    bit decided;
    bit upstream_fire;
    bit beat_fire;
    bit fill_done_expected;
    int unpin_line;
    int drained_line;
    int merge_credit;
    int tag_set;

    if (!rst_n || first_cycle) begin
      checks++;
      if (up_req_ready || up_wdata_ready || ing_dp_scrub_ready)
        fail("ready in reset or just after it");
    end
    if (!rst_n) return;
    first_cycle = 1'b0;

    // credits and errors registered in the previous cycle
    checks++;
    if (int'(up_rd_credit) != expect_rd_credit)
      fail($sformatf("read credit %0d, expected %0d", up_rd_credit, expect_rd_credit));
    if (int'(up_wr_credit) != expect_wr_credit)
      fail($sformatf("write credit %0d, expected %0d", up_wr_credit, expect_wr_credit));
    if (ing_crg_proto_err != expect_proto || (expect_proto && ing_crg_proto_tag != expect_proto_tag)) begin
      fail("protocol error pulse");
    end
    if (up_wr_credit != 0) credit_log.push_back(int'(up_wr_credit));
    if (up_rd_credit == 2'd2) read_credit_pairs++;
    if (ing_crg_proto_err) proto_log.push_back(int'(ing_crg_proto_tag));
    read_credits += int'(up_rd_credit);
    write_credits += int'(up_wr_credit);
    expect_proto = 1'b0;

    if (mnt_ing_busy && (up_req_ready || up_wdata_ready || ing_dp_scrub_ready || ing_dp_wr_valid)) begin
      fail("transfer offered while maintenance holds the ingress");
    end

    // decision
    action = HZ_HOLD;
    line = -1;
    decided = dut.s1_valid_q && !dut.fill_q;
    if (decided) begin
      if (fill_busy) fail("decision while a write fills");
      check_decision(action, line);
    end else if (ing_txq_ins_valid_s1 || ing_txq_fill_set_valid) begin
      fail("insert without a request");
    end

    merge_credit = 0;
    tag_set = -1;
    if (action != HZ_HOLD) begin
      request_t head;
      head = pending_list.pop_front();
      head_logged = 1'b0;
      idle_cycles = 0;
      decision_log.push_back('{head.id, action, line, cycle});
      case (action)
        HZ_READ_NEW, HZ_READ_LINK, HZ_READ_FWD: begin
          tag_set = int'(head.tag);
          if (action != HZ_READ_NEW) ref_pins[line]++;
          if (action == HZ_READ_FWD)
            forward_expect.push_back('{tag: head.tag, from_wbuf: 1'b1, link_valid: 1'b0,
                                     line: wbidx_t'(line), error: 1'b0});
        end
        default: begin
          fill_busy = 1'b1;
          fill_request = head;
          fill_line = line;
          fill_merge = action == HZ_WRITE_MERGE;
          fill_beats = 0;
          if (action == HZ_WRITE_NEW) begin
            ref_alloc[line]   = 1'b1;
            ref_drained[line] = 1'b0;
          end else if (!head.scrub) begin
            merge_credit = 1;
          end
        end
      endcase
    end

    // write beats
    upstream_fire = up_wdata_valid && up_wdata_ready;
    beat_fire = ing_dp_wr_valid && dp_ing_wr_ready;
    fill_done_expected = 1'b0;
    if (beat_fire) begin
      bmask_t mask;
      checks++;
      if (!fill_busy) begin
        fail("write beat without a decided write");
      end else begin
        mask = fill_request.scrub ? '0 : fill_request.mask[fill_beats];
        if (int'(ing_dp_wr_line) != fill_line || ing_dp_wr_beat != fill_beats[0]
            || ing_dp_wr_merge != fill_merge || ing_dp_wr_mask != mask) begin
          fail($sformatf(
               "beat %0d of request %0d: line %0d merge %0b",
               fill_beats,
               fill_request.id,
               ing_dp_wr_line,
               ing_dp_wr_merge
               ));
        end
        if (!fill_request.scrub) begin
          if (!upstream_fire) fail("beat written without the upstream handshake");
          if (beat_list.size() == 0 || beat_list[0].id != fill_request.id)
            fail("beat of another write");
          if (ing_dp_wr_data != fill_request.data[fill_beats]) fail("beat data");
        end
        if (ing_dp_wr_merge) buffer_mask[ing_dp_wr_line][ing_dp_wr_beat] |= ing_dp_wr_mask;
        else buffer_mask[ing_dp_wr_line][ing_dp_wr_beat] = ing_dp_wr_mask;
        fill_beats++;
        fill_done_expected = fill_beats == 2;
      end
    end else if (upstream_fire) begin
      fail("upstream beat taken without a write-buffer write");
    end
    if (upstream_fire) begin
      beat_next++;
      if (beat_next == 2) begin
        beat_next = 0;
        void'(beat_list.pop_front());
      end
    end

    // fill done and write response
    if (ing_txq_fill_done_valid != fill_done_expected) fail("fill done timing");
    if (fill_done_expected) begin
      bit full;
      full = !fill_request.scrub && fill_request.mask[0] == '1 && fill_request.mask[1] == '1;
      if (int'(ing_txq_fill_done_idx) != fill_line || ing_txq_fill_done_full != full)
        fail("fill done fields");
      for (int beat = 0; beat < 2; beat++) begin
        bmask_t mask;
        mask = fill_request.scrub ? '0 : fill_request.mask[beat];
        ref_mask[fill_line][beat] = fill_merge ? ref_mask[fill_line][beat] | mask : mask;
        if (buffer_mask[fill_line][beat] != ref_mask[fill_line][beat])
          fail($sformatf("mask word %0d of line %0d", beat, fill_line));
      end
      if (!fill_request.scrub) begin
        wrsp_expect.push_back(fill_request.tag);
        ref_wrsp_count++;
      end
      fill_busy = 1'b0;
    end

    // forwarded reads
    if (ing_dp_fwd_valid && dp_ing_fwd_ready) begin
      rd_done_t expected;
      checks++;
      if (forward_expect.size() == 0) begin
        fail("unexpected forwarded read");
      end else begin
        expected = forward_expect.pop_front();
        if (ing_dp_fwd != expected) fail("forwarded read fields");
        return_list.push_back('{expected.tag, 1'b1, expected.line});
      end
    end

    // write responses
    if (up_wrsp_valid && up_wrsp_ready) begin
      checks++;
      if (wrsp_expect.size() == 0) fail("unexpected write response");
      else if (up_wrsp_tag != wrsp_expect.pop_front()) fail("write response order");
      ref_wrsp_count--;
    end

    // upstream and scrub handshakes
    if (dp_ing_scrub_valid && ing_dp_scrub_ready) begin
      request_t request;
      request = '{default: '0};
      request.id = next_id++;
      request.write = 1'b1;
      request.scrub = 1'b1;
      request.addr = scrub_list.pop_front();
      pending_list.push_back(request);
      scrub_ids.push_back(request.id);
      scrub_taken = 1'b1;
    end
    if (up_req_valid && up_req_ready) begin
      request_t request;
      request = send_list.pop_front();
      pending_list.push_back(request);
      if (request.write) write_credits--;
      else read_credits--;
      request_taken = 1'b1;
    end
    if (upstream_fire) beat_taken = 1'b1;

    // queue stand-in: inserts, fills, grants
    if (ing_txq_ins_valid_s1 && !ing_txq_ins_s1.write) begin
      slot = -1;
      foreach (read_queue[index]) if (!read_queue[index].valid && slot < 0) slot = index;
      read_queue[slot] = '{
          1'b1,
          ing_txq_ins_s1.addr,
          ing_txq_ins_s1.tag,
          ing_txq_ins_s1.link_valid,
          ing_txq_ins_s1.link_idx
      };
    end
    if (ing_txq_ins_valid_s1 && ing_txq_ins_s1.write) begin
      write_queue[ing_txq_ins_s1.wr_line] = '{
          1'b1,
          ing_txq_ins_s1.addr,
          1'b1,
          1'b1,
          1'b0,
          ing_txq_ins_s1.dep_valid,
          ing_txq_ins_s1.dep_idx
      };
      if (ing_txq_ins_s1.dep_valid) write_queue[ing_txq_ins_s1.dep_idx].newest = 1'b0;
    end
    if (ing_txq_fill_set_valid) write_queue[ing_txq_fill_set_idx].fill = 1'b1;
    if (ing_txq_fill_done_valid) begin
      write_queue[ing_txq_fill_done_idx].fill = 1'b0;
      write_queue[ing_txq_fill_done_idx].full |= ing_txq_fill_done_full;
    end
    if (grant_read_slot >= 0) begin
      read_entry_t entry;
      entry = read_queue[grant_read_slot];
      if (!entry.valid) fail("forced grant of an empty read entry");
      read_queue[grant_read_slot].valid = 1'b0;
      return_list.push_back('{entry.tag, entry.link_valid, entry.link});
      if (force_grant_read.size() > 0 && force_grant_read[0] == grant_read_slot)
        void'(force_grant_read.pop_front());
    end
    // A write coalesced into in its pick cycle is fill-pending in its push
    // cycle and loses the push, as does one that the guard refuses.
    if (push_write_line >= 0) begin
      if (ing_txq_fill_set_valid && int'(ing_txq_fill_set_idx) == push_write_line)
        fail("coalesce into a write in its push cycle");
      if (write_queue[push_write_line].fill) begin
        cancelled_grants++;
      end else if (push_cancel) begin
        refused_pushes++;
      end else begin
        write_queue[push_write_line].valid = 1'b0;
        drain_list.push_back(push_write_line);
        foreach (write_queue[other]) begin
          if (write_queue[other].dep_valid && int'(write_queue[other].dep) == push_write_line) begin
            write_queue[other].dep_valid = 1'b0;
          end
        end
        if (force_grant_write.size() > 0 && force_grant_write[0] == push_write_line)
          void'(force_grant_write.pop_front());
      end
    end
    push_write_line = grant_write_line;

    // datapath stand-in: drains and returns
    unpin_line = -1;
    drained_line = -1;
    if (drain_index >= 0) begin
      drained_line = drain_list[drain_index];
      drain_list.delete(drain_index);
      if (force_drain.size() > 0 && force_drain[0] == drained_line) void'(force_drain.pop_front());
    end
    if (return_index >= 0) begin
      return_t entry;
      entry = return_list[return_index];
      return_list.delete(return_index);
      if (force_return.size() > 0 && force_return[0] == entry.tag) void'(force_return.pop_front());
      ref_tag_busy[entry.tag] = 1'b0;
      tag_out[entry.tag] = 1'b0;
      if (entry.pinned) unpin_line = int'(entry.line);
    end
    if (tag_set >= 0) ref_tag_busy[tag_set] = 1'b1;

    // reference line release, in either order of drain and last unpin
    wr_credit = merge_credit;
    if (unpin_line >= 0) begin
      if (ref_pins[unpin_line] == 0) fail("unpin of an unpinned line");
      ref_pins[unpin_line]--;
    end
    if (drained_line >= 0) begin
      if (!ref_alloc[drained_line]) fail("drain of a free line");
      ref_drained[drained_line] = 1'b1;
    end
    for (int index = 0; index < 2; index++) begin
      int candidate;
      candidate = index == 0 ? drained_line : unpin_line;
      if (candidate >= 0 && ref_alloc[candidate] && ref_drained[candidate] && ref_pins[candidate] == 0) begin
        ref_alloc[candidate]   = 1'b0;
        ref_drained[candidate] = 1'b0;
        if (candidate != ScrubLine) wr_credit++;
      end
    end
    rd_credit = int'(txq_ing_rd_free) + int'(action == HZ_READ_FWD);
    expect_rd_credit = rd_credit;
    expect_wr_credit = wr_credit;

    // stuck detection
    if (pending_list.size() > 0) idle_cycles++;
    if (idle_cycles > Watchdog) begin
      fail("no decision for too long");
      if (pending_list.size() > 0) begin
        $display("  head %p", pending_list[0]);
        begin
          view_t view;
          view = make_view(pending_list[0]);
          $display(
              "  view tag_busy %b read_queued %b write_found %b line %0d full %b pins %0d space %b fwd %b wrsp %b line %b",
              view.tag_busy, view.read_queued, view.write_found, view.write_line, view.write_full,
              view.write_pins, view.read_space, view.forward_space, view.response_space,
              view.line_available);
        end
        $display("  reads %0d limit %0d drains %0d returns %0d wrsp %0d busy %b", read_count(),
                 read_limit, drain_list.size(), return_list.size(), ref_wrsp_count, mnt_ing_busy);
      end
      idle_cycles = 0;
    end
  endtask

  // inputs at rest
  task automatic idle_inputs();
    request_taken = 1'b0;
    beat_taken = 1'b0;
    scrub_taken = 1'b0;
    up_req_valid = 1'b0;
    up_req = '0;
    up_wdata_valid = 1'b0;
    up_wdata = '0;
    up_wrsp_ready = 1'b0;
    mnt_ing_busy = 1'b0;
    txq_ing_rd_match_s1 = '0;
    txq_ing_wr_match_s1 = '0;
    txq_ing_wr_dep_valid_s1 = 1'b0;
    txq_ing_wr_dep_idx_s1 = '0;
    txq_ing_wr_full_s1 = 1'b0;
    txq_ing_rd_space = 1'b0;
    txq_ing_rd_free = 1'b0;
    txq_ing_wr_granted_s1 = 1'b0;
    dp_ing_wr_ready = 1'b0;
    dp_ing_fwd_ready = 1'b0;
    dp_ing_tag_free_valid = 1'b0;
    dp_ing_tag_free = '0;
    dp_ing_unpin_valid = 1'b0;
    dp_ing_unpin_line = '0;
    dp_ing_drained_valid = 1'b0;
    dp_ing_drained_line = '0;
    dp_ing_scrub_valid = 1'b0;
    dp_ing_scrub_addr = '0;
    grant_read_slot = -1;
    grant_write_line = -1;
    push_write_line = -1;
    push_cancel = 1'b0;
    drain_index = -1;
    return_index = -1;
  endtask

  // environment loop: drive after the falling edge, observe before the rising edge

  initial begin
    cycle = 0;
    first_cycle = 1'b0;
    reset_cycles = 4;
    rst_n = 1'b1;
    idle_inputs();
    #0.1ns rst_n = 1'b0;
    forever begin
      @(negedge clk);
      if (reset_cycles > 0) begin
        rst_n = 1'b0;
        clear_environment();
        idle_inputs();
        reset_cycles--;
      end else begin
        if (!rst_n) begin
          foreach (after_reset_list[index]) send(after_reset_list[index]);
          after_reset_list.delete();
          first_cycle = 1'b1;
        end
        rst_n = 1'b1;
        drive();
      end
      #0.5ns;
      if ($test$plusargs("trace"))
        $display(
            "%0d rst %b req %b/%b wd %b/%b s1 %b fill %b act %s lookup %h pend %0d send %0d",
            cycle,
            rst_n,
            up_req_valid,
            up_req_ready,
            up_wdata_valid,
            up_wdata_ready,
            dut.s1_valid_q,
            dut.fill_q,
            dut.hz_action.name(),
            ing_txq_lookup_s1,
            pending_list.size(),
            send_list.size()
        );
      observe();
      cycle++;
    end
  end

  // test helpers
  function automatic line_addr_t addr_of(int number);
    line_addr_t addr;
    addr.row  = row_t'(number * 37 + 5);
    addr.bank = bank_t'(number % NUM_BANKS);
    addr.col  = lcol_t'(number % 4);
    return addr;
  endfunction

  function automatic bmask_t partial_mask();
    return random_mask(0);
  endfunction

  task automatic directed_knobs();
    p_request = 100;
    p_wdata = 100;
    p_grant_read = 0;
    p_grant_write = 0;
    p_write_cancel = 0;
    p_drain = 0;
    p_return = 0;
    p_wr_ready = 100;
    p_fwd_ready = 100;
    p_wrsp_ready = 100;
    p_busy_start = 0;
    p_busy_stop = 100;
    read_limit = RQ_DEPTH;
  endtask

  function automatic int find_decision(int id);
    foreach (decision_log[index]) if (decision_log[index].id == id) return index;
    return -1;
  endfunction

  task automatic expect_action(request_t request, hz_action_e action, output int line);
    int index;
    line = -1;
    for (int wait_count = 0; wait_count < 400; wait_count++) begin
      index = find_decision(request.id);
      if (index >= 0) break;
      @(posedge clk);
    end
    checks++;
    if (index < 0) begin
      fail($sformatf("request %0d never decided, expected %s", request.id, action.name()));
    end else begin
      line = decision_log[index].line;
      if (decision_log[index].action != action) begin
        fail($sformatf(
             "request %0d: %s, expected %s",
             request.id,
             decision_log[index].action.name(),
             action.name()
             ));
      end
    end
  endtask

  task automatic send_expect(request_t request, hz_action_e action, output int line);
    send(request);
    expect_action(request, action, line);
  endtask

  task automatic expect_held(request_t request, int count);
    repeat (count) @(posedge clk);
    checks++;
    if (find_decision(request.id) >= 0) fail($sformatf("request %0d not held", request.id));
    if (pending_list.size() == 0 || pending_list[0].id != request.id) begin
      fail($sformatf("request %0d is not the held request", request.id));
    end
  endtask

  task automatic grant_read_of(line_addr_t addr);
    int slot;
    slot = find_read_slot(addr);
    if (slot < 0) begin
      fail("no read to grant");
      return;
    end
    force_grant_read.push_back(slot);
    while (force_grant_read.size() > 0) @(posedge clk);
  endtask

  task automatic grant_write_of(line_addr_t addr, output int line);
    line = -1;
    foreach (write_queue[index])
      if (write_queue[index].valid && write_queue[index].addr == addr) line = index;
    if (line < 0) begin
      fail("no write to grant");
      return;
    end
    force_grant_write.push_back(line);
    for (int wait_count = 0; wait_count < 400 && force_grant_write.size() > 0; wait_count++)
      @(posedge clk);
    if (force_grant_write.size() > 0) fail("write grant never taken");
  endtask

  task automatic drain_line(int line);
    force_drain.push_back(line);
    for (int wait_count = 0; wait_count < 400 && force_drain.size() > 0; wait_count++)
      @(posedge clk);
    if (force_drain.size() > 0) fail("drain never taken");
  endtask

  task automatic return_tag(int tag);
    force_return.push_back(tag_t'(tag));
    for (int wait_count = 0; wait_count < 400 && force_return.size() > 0; wait_count++)
      @(posedge clk);
    if (force_return.size() > 0) fail("return never taken");
  endtask

  task automatic wait_forwarded(int tag);
    for (int wait_count = 0; wait_count < 400 && find_return(tag_t'(tag)) < 0; wait_count++)
      @(posedge clk);
    if (find_return(tag_t'(tag)) < 0) fail("forwarded read never left");
  endtask

  function automatic bit environment_empty();
    if (send_list.size() != 0 || beat_list.size() != 0 || pending_list.size() != 0) return 1'b0;
    if (scrub_list.size() != 0 || fill_busy || drain_list.size() != 0 || return_list.size() != 0)
      return 1'b0;
    if (forward_expect.size() != 0 || wrsp_expect.size() != 0) return 1'b0;
    foreach (read_queue[slot]) if (read_queue[slot].valid) return 1'b0;
    foreach (write_queue[line]) if (write_queue[line].valid) return 1'b0;
    foreach (ref_alloc[line]) if (ref_alloc[line]) return 1'b0;
    return 1'b1;
  endfunction

  // let everything finish, then every credit must be back
  task automatic drain_everything(string name);
    p_request = 100;
    p_wdata = 100;
    p_grant_read = 50;
    p_grant_write = 50;
    p_write_cancel = 0;
    p_drain = 50;
    p_return = 50;
    p_wr_ready = 100;
    p_fwd_ready = 100;
    p_wrsp_ready = 100;
    p_busy_start = 0;
    p_busy_stop = 100;
    for (int wait_count = 0; wait_count < 20000 && !environment_empty(); wait_count++)
      @(posedge clk);
    repeat (4) @(posedge clk);
    checks++;
    if (!environment_empty()) fail($sformatf("%s: traffic did not finish", name));
    if (read_credits != UP_RD_CREDITS || write_credits != UP_WR_CREDITS) begin
      fail($sformatf("%s: credits %0d read, %0d write at the end", name, read_credits, write_credits
           ));
    end
    if (ing_mnt_busy) fail($sformatf("%s: ingress busy at the end", name));
    directed_knobs();
  endtask

  function automatic bit log_is(int expected[$], int log[$]);
    if (expected.size() != log.size()) return 1'b0;
    foreach (expected[index]) if (expected[index] != log[index]) return 1'b0;
    return 1'b1;
  endfunction

  task automatic expect_credits(string name, int expected[$]);
    repeat (3) @(posedge clk);
    checks++;
    if (!log_is(expected, credit_log))
      fail($sformatf("%s: write credits %p, expected %p", name, credit_log, expected));
    credit_log.delete();
  endtask

  task automatic expect_no_credits(string name);
    int none[$];
    expect_credits(name, none);
  endtask

  // each action of the decision table
  task automatic test_actions();
    request_t request;
    int line_a;
    int line;
    $display("test: actions");
    directed_knobs();
    send_expect(make_write(addr_of(0), 1, '1, '1), HZ_WRITE_NEW, line_a);
    send_expect(make_read(addr_of(0), 1), HZ_READ_FWD, line);
    if (line != line_a) fail("forward from the wrong line");
    send_expect(make_write(addr_of(1), 2, partial_mask(), '1), HZ_WRITE_NEW, line);
    send_expect(make_read(addr_of(1), 2), HZ_READ_LINK, line);
    send_expect(make_read(addr_of(2), 3), HZ_READ_NEW, line);
    send_expect(make_write(addr_of(3), 3, '1, partial_mask()), HZ_WRITE_NEW, line_a);
    send_expect(make_write(addr_of(3), 4, partial_mask(), '1), HZ_WRITE_MERGE, line);
    if (line != line_a) fail("coalesce into the wrong line");
    send_expect(make_read(addr_of(3), 4), HZ_READ_LINK, line);
    send_expect(make_write(addr_of(0), 5, '1, '1), HZ_WRITE_NEW, line);
    send_expect(make_read(addr_of(0), 5), HZ_READ_FWD, line_a);
    if (line_a != line) fail("forward not from the newest write");
    drain_everything("actions");
  endtask

  // a fourth read to a pinned line waits for a pin to go
  task automatic test_pin_limit();
    request_t fourth;
    int line;
    $display("test: pin limit");
    directed_knobs();
    send_expect(make_write(addr_of(5), 6, '1, '1), HZ_WRITE_NEW, line);
    for (int tag = 10; tag < 13; tag++) send_expect(make_read(addr_of(5), tag), HZ_READ_FWD, line);
    fourth = make_read(addr_of(5), 13);
    send(fourth);
    expect_held(fourth, 30);
    return_tag(11);
    expect_action(fourth, HZ_READ_FWD, line);
    drain_everything("pin limit");
  endtask

  // write after read: the write waits for the read to leave the read queue
  task automatic test_war();
    request_t write;
    int line;
    $display("test: write after read");
    directed_knobs();
    send_expect(make_read(addr_of(6), 20), HZ_READ_NEW, line);
    write = make_write(addr_of(6), 7, '1, '1);
    send(write);
    expect_held(write, 30);
    grant_read_of(addr_of(6));
    expect_action(write, HZ_WRITE_NEW, line);
    drain_everything("write after read");

    // a read of another row with the same signature holds the write as well
    begin
      line_addr_t other;
      other = addr_of(6);
      other.row = other.row + row_t'(1 << SigWidth);
      send_expect(make_read(addr_of(6), 21), HZ_READ_NEW, line);
      write = make_write(other, 8, '1, '1);
      send(write);
      expect_held(write, 30);
      grant_read_of(addr_of(6));
      expect_action(write, HZ_WRITE_NEW, line);
      drain_everything("write after a read of the same signature");
    end
  endtask

  // a coalesced write returns its credit at once
  task automatic test_coalesce_credit();
    int line;
    $display("test: coalesce credit");
    directed_knobs();
    send_expect(make_write(addr_of(7), 8, partial_mask(), partial_mask()), HZ_WRITE_NEW, line);
    credit_log.delete();
    send_expect(make_write(addr_of(7), 9, partial_mask(), '1), HZ_WRITE_MERGE, line);
    expect_credits("coalesce", '{1});
    drain_everything("coalesce credit");
  endtask

  // a line frees after its drain and its last unpin, in either order
  task automatic test_line_release();
    int line;
    int granted;
    $display("test: line release");
    directed_knobs();
    send_expect(make_write(addr_of(8), 10, '1, '1), HZ_WRITE_NEW, line);
    send_expect(make_read(addr_of(8), 21), HZ_READ_FWD, line);
    wait_forwarded(21);
    credit_log.delete();
    grant_write_of(addr_of(8), granted);
    drain_line(granted);
    expect_no_credits("drained, pinned");
    return_tag(21);
    expect_credits("drained, then unpinned", '{1});

    send_expect(make_write(addr_of(9), 11, partial_mask(), '1), HZ_WRITE_NEW, line);
    send_expect(make_read(addr_of(9), 22), HZ_READ_LINK, line);
    grant_read_of(addr_of(9));
    return_tag(22);
    expect_no_credits("unpinned, not drained");
    grant_write_of(addr_of(9), granted);
    drain_line(granted);
    expect_credits("unpinned, then drained", '{1});
    drain_everything("line release");
  endtask

  // a read on a busy tag is held and logged once
  task automatic test_busy_tag();
    request_t second;
    int line;
    $display("test: busy tag");
    directed_knobs();
    proto_log.delete();
    send_expect(make_read(addr_of(10), 30), HZ_READ_NEW, line);
    second = make_read(addr_of(11), 30);
    send(second);
    expect_held(second, 30);
    checks++;
    if (!log_is('{30}, proto_log))
      fail($sformatf("protocol errors %p, expected one for tag 30", proto_log));
    grant_read_of(addr_of(10));
    return_tag(30);
    expect_action(second, HZ_READ_NEW, line);
    checks++;
    if (proto_log.size() != 1) fail("protocol error logged again");
    drain_everything("busy tag");
  endtask

  // responses come in write order, and a full response FIFO holds the next write
  task automatic test_response_order();
    request_t writes[6];
    int line;
    $display("test: write responses");
    directed_knobs();
    p_wrsp_ready = 0;
    foreach (writes[index]) begin
      writes[index] = make_write(addr_of(12 + index), 40 + index, random_mask(50), random_mask(50));
      send(writes[index]);
    end
    for (int index = 0; index < 4; index++) expect_action(writes[index], HZ_WRITE_NEW, line);
    expect_held(writes[4], 30);
    p_wrsp_ready = 30;
    expect_action(writes[4], HZ_WRITE_NEW, line);
    expect_action(writes[5], HZ_WRITE_NEW, line);
    drain_everything("write responses");
  endtask

  // two line releases and a coalesce in one cycle, and a grant with a forward
  task automatic test_credit_counts();
    int line_a;
    int line_b;
    int line;
    int slot;
    $display("test: credit counts");
    directed_knobs();
    send_expect(make_write(addr_of(18), 12, '1, '1), HZ_WRITE_NEW, line_a);
    send_expect(make_read(addr_of(18), 50), HZ_READ_FWD, line);
    wait_forwarded(50);
    grant_write_of(addr_of(18), line);
    drain_line(line_a);
    send_expect(make_write(addr_of(19), 13, '1, '1), HZ_WRITE_NEW, line_b);
    grant_write_of(addr_of(19), line);
    send_expect(make_write(addr_of(20), 14, partial_mask(), '1), HZ_WRITE_NEW, line);
    credit_log.delete();
    inject_addr = addr_of(20);
    inject_drain = line_b;
    inject_return = 50;
    inject_grant_read = -1;
    inject_push_write = -1;
    inject_armed = 1'b1;
    send_expect(make_write(addr_of(20), 15, '1, partial_mask()), HZ_WRITE_MERGE, line);
    expect_credits("release, release and coalesce", '{3});

    send_expect(make_read(addr_of(21), 51), HZ_READ_NEW, line);
    send_expect(make_write(addr_of(22), 16, '1, '1), HZ_WRITE_NEW, line);
    slot = find_read_slot(addr_of(21));
    read_credit_pairs = 0;
    inject_addr = addr_of(22);
    inject_drain = -1;
    inject_return = -1;
    inject_grant_read = slot;
    inject_push_write = -1;
    inject_armed = 1'b1;
    send_expect(make_read(addr_of(22), 52), HZ_READ_FWD, line);
    repeat (3) @(posedge clk);
    checks++;
    if (read_credit_pairs != 1)
      fail("grant and forward in one cycle did not return two read credits");
    drain_everything("credit counts");
  endtask

  // A request that finds a write in its push cycle waits one cycle and is then
  // decided against the queue without it, or with it after a refused push.
  task automatic granted_case(string name, request_t request, int line, bit cancel,
                              hz_action_e action);
    int index;
    int found;
    inject_addr = request.addr;
    inject_drain = -1;
    inject_return = -1;
    inject_grant_read = -1;
    inject_push_write = line;
    inject_push_cancel = cancel;
    inject_armed = 1'b1;
    send_expect(request, action, found);
    index = find_decision(request.id);
    checks++;
    if (inject_armed) fail($sformatf("%s: push never injected", name));
    else if (index >= 0 && decision_log[index].cycle != inject_cycle + 1)
      fail($sformatf(
           "%s: decided %0d cycles after the push", name, decision_log[index].cycle - inject_cycle
           ));
  endtask

  task automatic test_granted_hold();
    int line_a;
    int line;
    $display("test: write in its push cycle");
    directed_knobs();

    // pushed: the read finds no write and the write takes a line of its own
    send_expect(make_write(addr_of(30), 20, '1, '1), HZ_WRITE_NEW, line_a);
    granted_case("read, pushed", make_read(addr_of(30), 56), line_a, 1'b0, HZ_READ_NEW);
    send_expect(make_write(addr_of(31), 21, partial_mask(), '1), HZ_WRITE_NEW, line_a);
    granted_case("write, pushed", make_write(addr_of(31), 22, '1, '1), line_a, 1'b0, HZ_WRITE_NEW);
    drain_everything("write in its push cycle");

    // refused: the request is decided against the write that stays
    send_expect(make_write(addr_of(32), 23, '1, '1), HZ_WRITE_NEW, line_a);
    granted_case("read, refused", make_read(addr_of(32), 57), line_a, 1'b1, HZ_READ_FWD);
    send_expect(make_write(addr_of(33), 24, partial_mask(), '1), HZ_WRITE_NEW, line_a);
    granted_case("write, refused", make_write(addr_of(33), 25, '1, '1), line_a, 1'b1,
                 HZ_WRITE_MERGE);
    drain_everything("refused push");
  endtask

  // scrub corrections on line 31
  task automatic test_scrub();
    request_t read;
    int line;
    int granted;
    $display("test: scrub correction");
    directed_knobs();
    scrub_checked = scrub_ids.size();
    credit_log.delete();
    scrub_list.push_back(addr_of(23));
    wait_scrub_decision(HZ_WRITE_NEW, line);
    if (line != ScrubLine) fail("scrub correction not on line 31");
    expect_no_credits("scrub correction");
    send_expect(make_write(addr_of(23), 17, partial_mask(), partial_mask()), HZ_WRITE_MERGE, line);
    if (line != ScrubLine) fail("write did not coalesce into the scrub correction");
    expect_credits("coalesce into scrub", '{1});
    send_expect(make_read(addr_of(23), 53), HZ_READ_LINK, line);
    if (line != ScrubLine) fail("read not linked to the scrub correction");

    // line 31 in use: the next correction waits, upstream traffic does not
    send_expect(make_read(addr_of(24), 54), HZ_READ_NEW, line);
    scrub_list.push_back(addr_of(24));
    repeat (30) @(posedge clk);
    checks++;
    if (scrub_list.size() != 1) fail("scrub correction taken while line 31 is in use");
    send_expect(make_read(addr_of(25), 55), HZ_READ_NEW, line);
    grant_read_of(addr_of(23));
    return_tag(53);
    grant_write_of(addr_of(23), granted);
    drain_line(ScrubLine);
    expect_no_credits("line 31 release");

    // accepted now, then held by the queued read to its line
    for (int wait_count = 0; wait_count < 100 && scrub_list.size() > 0; wait_count++)
      @(posedge clk);
    checks++;
    if (scrub_list.size() != 0) fail("scrub correction not taken after line 31 freed");
    repeat (20) @(posedge clk);
    checks++;
    if (pending_list.size() != 1 || !pending_list[0].scrub)
      fail("scrub correction not held by the read");
    grant_read_of(addr_of(24));
    wait_scrub_decision(HZ_WRITE_NEW, line);
    drain_everything("scrub correction");

    // a correction for a line with an unpinned write coalesces into it
    send_expect(make_write(addr_of(26), 18, '1, partial_mask()), HZ_WRITE_NEW, granted);
    credit_log.delete();
    scrub_list.push_back(addr_of(26));
    wait_scrub_decision(HZ_WRITE_MERGE, line);
    if (line != granted) fail("scrub correction coalesced into the wrong line");
    expect_no_credits("scrub coalesce");
    checks++;
    if (ref_alloc[ScrubLine]) fail("line 31 taken by a coalesced correction");
    drain_everything("scrub coalesce");
  endtask

  task automatic wait_scrub_decision(hz_action_e action, output int line);
    int index;
    line = -1;
    for (int wait_count = 0; wait_count < 400; wait_count++) begin
      if (scrub_ids.size() > scrub_checked && find_decision(scrub_ids[scrub_checked]) >= 0) break;
      @(posedge clk);
    end
    checks++;
    if (scrub_ids.size() <= scrub_checked || find_decision(scrub_ids[scrub_checked]) < 0) begin
      fail("scrub correction never decided");
      return;
    end
    index = find_decision(scrub_ids[scrub_checked]);
    scrub_checked++;
    line = decision_log[index].line;
    if (decision_log[index].action != action) begin
      fail($sformatf(
           "scrub correction %s, expected %s", decision_log[index].action.name(), action.name()));
    end
  endtask

  // random traffic on a few lines
  function automatic void add_random_request(int lines, int write_percent, int full_percent,
                                             int busy_tag_percent);
    int tags[$];
    line_addr_t addr;
    addr = addr_of(100 + $urandom % lines);
    if (chance(write_percent)) begin
      send(make_write(
           addr, $urandom % NUM_TAGS, random_mask(full_percent), random_mask(full_percent)));
      return;
    end
    foreach (tag_out[tag]) if (!tag_out[tag]) tags.push_back(tag);
    if (tags.size() == 0 || chance(busy_tag_percent)) begin
      send(make_read(addr, $urandom % NUM_TAGS));
    end else begin
      int tag;
      tag = tags[$urandom%tags.size()];
      tag_out[tag] = 1'b1;
      send(make_read(addr, tag));
    end
  endfunction

  task automatic test_random(int phase, int requests);
    int lines;
    int write_percent;
    int full_percent;
    int busy_tag_percent;
    int reset_at;
    $display("test: random phase %0d", phase);
    lines = 2 + $urandom % 6;
    write_percent = 20 + $urandom % 60;
    full_percent = $urandom % 100;
    busy_tag_percent = phase % 3 == 0 ? 2 : 0;
    p_request = 30 + $urandom % 71;
    p_wdata = 30 + $urandom % 71;
    p_grant_read = 5 + $urandom % 60;
    p_grant_write = 5 + $urandom % 60;
    p_write_cancel = $urandom % 30;
    p_drain = 10 + $urandom % 60;
    p_return = 10 + $urandom % 60;
    p_wr_ready = 40 + $urandom % 61;
    p_fwd_ready = 30 + $urandom % 71;
    p_wrsp_ready = 20 + $urandom % 81;
    p_busy_start = phase % 2 == 0 ? 1 : 0;
    p_busy_stop = 25;
    read_limit = 4 + $urandom % (RQ_DEPTH - 3);
    reset_at = phase % 4 == 1 ? requests / 2 : -1;
    for (int count = 0; count < requests; count++) begin
      while (send_list.size() > 3) @(posedge clk);
      if (count == reset_at) begin
        after_reset_list.push_back(make_read(addr_of(100), 0));
        after_reset_list.push_back(make_write(addr_of(100), 1, '1, '1));
        reset_cycles = 3;
        while (reset_cycles > 0 || !rst_n) @(posedge clk);
        $display("  reset in mid-traffic at cycle %0d", cycle);
      end
      add_random_request(lines, write_percent, full_percent, busy_tag_percent);
      if (chance(2) && scrub_list.size() == 0)
        scrub_list.push_back(addr_of(100 + $urandom % lines));
    end
    drain_everything($sformatf("random phase %0d", phase));
  endtask

  // test sequence
  initial begin
    int unsigned seed;
    int phases;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("phases=%d", phases)) phases = 12;
    void'($urandom(seed));
    errors = 0;
    checks = 0;
    next_id = 0;
    scrub_checked = 0;
    read_credit_pairs = 0;
    cancelled_grants = 0;
    refused_pushes = 0;
    granted_holds = 0;
    directed_knobs();
    wait (reset_cycles == 0 && rst_n === 1'b1);
    repeat (3) @(posedge clk);

    test_actions();
    test_pin_limit();
    test_war();
    test_coalesce_credit();
    test_line_release();
    test_busy_tag();
    test_response_order();
    test_credit_counts();
    test_scrub();
    test_granted_hold();
    for (int phase = 0; phase < phases; phase++) test_random(phase, 1500);

    begin
      int histogram[hz_action_e];
      foreach (decision_log[index]) histogram[decision_log[index].action]++;
      foreach (histogram[action]) $display("  %s: %0d", action.name(), histogram[action]);
      $display("  grants cancelled by a coalesce: %0d", cancelled_grants);
      $display("  pushes refused: %0d", refused_pushes);
      $display("  requests held by a write in its push cycle: %0d", granted_holds);
    end
    if (errors == 0 && checks > 0) begin
      $display("PASS: %0d checks in %0d cycles, %0d decisions", checks, cycle, decision_log.size());
    end else begin
      $fatal(1, "FAIL: %0d errors in %0d checks", errors, checks);
    end
    $finish;
  end

endmodule
