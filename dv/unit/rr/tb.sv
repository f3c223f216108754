module tb;

  import lbn_pkg::*;
  import ecc_model_pkg::*;

`ifdef LBN_TB_NO_ECC
  localparam bit ECC_EN = 1'b0;
`else
  localparam bit ECC_EN = 1'b1;
`endif

  localparam int LinePool = 24;
  localparam int AddressPool = 48;
  localparam int Lines = WB_LINES;
  localparam int HangCycles = 4000;
  localparam int StreamLines = 12;

  // operation kinds
  localparam int OpRead = 0;
  localparam int OpLink = 1;
  localparam int OpRmw = 2;
  localparam int OpScrub = 3;
  localparam int OpDrain = 4;
  localparam int OpFill = 5;
  localparam int OpForward = 6;

  class Op;
    int                kind;
    tag_t              tag;
    line_addr_t        addr;
    int                line;
    logic       [71:0] flips       [2] [8];
    bit                drop        [2];
    int                delay       [2];
    int                fault_from;
    int                slot_wanted;
    bit                after_fault;
    int                stray_at;
    beat_t             decoded     [2];
    bit                word_double [2] [8];
    bit                single_any;
    bit                double_any;

    function new(int kind);
      this.kind = kind;
      this.tag = '0;
      this.addr = '0;
      this.line = 0;
      this.fault_from = 2;
      this.slot_wanted = -1;
      this.after_fault = 1'b0;
      this.stray_at = -100;
      this.single_any = 1'b0;
      this.double_any = 1'b0;
      for (int beat = 0; beat < 2; beat++) begin
        this.drop[beat]  = 1'b0;
        this.delay[beat] = 0;
        for (int word = 0; word < 8; word++) begin
          this.flips[beat][word] = '0;
          this.word_double[beat][word] = 1'b0;
        end
      end
    endfunction
  endclass

  class Expect;
    Op  op;
    bit from_wbuf;
    int beats_taken;

    function new(Op op, bit from_wbuf);
      this.op = op;
      this.from_wbuf = from_wbuf;
      this.beats_taken = 0;
    endfunction
  endclass

  typedef struct {
    line_addr_t addr;
    bit         single;
    bit         uncorrectable;
  } log_t;

  typedef struct {
    int line;
    bit zero;
    int beat;
  } write_check_t;

  typedef struct {
    int     line;
    bit     beat;
    beat_t  data;
    bmask_t mask;
    bit     merge;
  } upstream_beat_t;

  // clock and reset
  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #2ns clk = ~clk;

  // design under test
  timing_t    grp_chn_timing;
  ctrl_cfg_t  grp_chn_cfg;
  logic       up_rdata_valid;
  logic       up_rdata_ready;
  up_rdata_t  up_rdata;
  logic       dfi_wrdata_en;
  beat_t      dfi_wrdata;
  ecc_beat_t  dfi_wrdata_ecc;
  bmask_t     dfi_wrdata_mask;
  logic       dfi_rddata_en;
  logic       dfi_rddata_valid;
  beat_t      dfi_rddata;
  ecc_beat_t  dfi_rddata_ecc;
  logic       ing_dp_wr_valid;
  logic       dp_ing_wr_ready;
  wbidx_t     ing_dp_wr_line;
  logic       ing_dp_wr_beat;
  beat_t      ing_dp_wr_data;
  bmask_t     ing_dp_wr_mask;
  logic       ing_dp_wr_merge;
  logic       ing_dp_fwd_valid;
  logic       dp_ing_fwd_ready;
  rd_done_t   ing_dp_fwd;
  logic       dp_ing_tag_free_valid;
  tag_t       dp_ing_tag_free;
  logic       dp_ing_unpin_valid;
  wbidx_t     dp_ing_unpin_line;
  logic       dp_ing_drained_valid;
  wbidx_t     dp_ing_drained_line;
  logic       dp_ing_scrub_valid;
  logic       ing_dp_scrub_ready;
  line_addr_t dp_ing_scrub_addr;
  logic       bke_dp_wr_start_valid;
  wbidx_t     bke_dp_wr_start_line;
  logic       bke_dp_wr_start_zero;
  logic       bke_dp_rd_start_valid;
  rd_issue_t  bke_dp_rd_start;
  logic       dp_bke_rmw_done_valid;
  bank_t      dp_bke_rmw_done_bank;
  logic       dp_bke_rd_block;
  logic       dp_mnt_scrub_valid;
  logic       mnt_dp_scrub_ready;
  line_addr_t dp_mnt_scrub_addr;
  logic       mnt_dp_scrub_hold;
  logic       crg_dp_scrub_load;
  line_addr_t crg_dp_scrub_addr;
  line_addr_t dp_crg_scrub_next;
  logic       dp_mnt_busy;
  logic       mnt_dp_rd_restart;
  logic       dp_crg_ecc_sbe;
  logic       dp_crg_ecc_dbe;
  line_addr_t dp_crg_ecc_addr;
  logic       dp_crg_scrub_fix;
  logic       dp_crg_rd_fault;
  logic       dp_crg_rd_beat;
  logic       dp_crg_wr_beat;

  lbn_datapath #(
      .ECC_EN(ECC_EN)
  ) dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .grp_chn_timing       (grp_chn_timing),
      .grp_chn_cfg          (grp_chn_cfg),
      .up_rdata_valid       (up_rdata_valid),
      .up_rdata_ready       (up_rdata_ready),
      .up_rdata             (up_rdata),
      .dfi_wrdata_en        (dfi_wrdata_en),
      .dfi_wrdata           (dfi_wrdata),
      .dfi_wrdata_ecc       (dfi_wrdata_ecc),
      .dfi_wrdata_mask      (dfi_wrdata_mask),
      .dfi_rddata_en        (dfi_rddata_en),
      .dfi_rddata_valid     (dfi_rddata_valid),
      .dfi_rddata           (dfi_rddata),
      .dfi_rddata_ecc       (dfi_rddata_ecc),
      .ing_dp_wr_valid      (ing_dp_wr_valid),
      .dp_ing_wr_ready      (dp_ing_wr_ready),
      .ing_dp_wr_line       (ing_dp_wr_line),
      .ing_dp_wr_beat       (ing_dp_wr_beat),
      .ing_dp_wr_data       (ing_dp_wr_data),
      .ing_dp_wr_mask       (ing_dp_wr_mask),
      .ing_dp_wr_merge      (ing_dp_wr_merge),
      .ing_dp_fwd_valid     (ing_dp_fwd_valid),
      .dp_ing_fwd_ready     (dp_ing_fwd_ready),
      .ing_dp_fwd           (ing_dp_fwd),
      .dp_ing_tag_free_valid(dp_ing_tag_free_valid),
      .dp_ing_tag_free      (dp_ing_tag_free),
      .dp_ing_unpin_valid   (dp_ing_unpin_valid),
      .dp_ing_unpin_line    (dp_ing_unpin_line),
      .dp_ing_drained_valid (dp_ing_drained_valid),
      .dp_ing_drained_line  (dp_ing_drained_line),
      .dp_ing_scrub_valid   (dp_ing_scrub_valid),
      .ing_dp_scrub_ready   (ing_dp_scrub_ready),
      .dp_ing_scrub_addr    (dp_ing_scrub_addr),
      .bke_dp_wr_start_valid(bke_dp_wr_start_valid),
      .bke_dp_wr_start_line (bke_dp_wr_start_line),
      .bke_dp_wr_start_zero (bke_dp_wr_start_zero),
      .bke_dp_rd_start_valid(bke_dp_rd_start_valid),
      .bke_dp_rd_start      (bke_dp_rd_start),
      .dp_bke_rmw_done_valid(dp_bke_rmw_done_valid),
      .dp_bke_rmw_done_bank (dp_bke_rmw_done_bank),
      .dp_bke_rd_block      (dp_bke_rd_block),
      .dp_mnt_scrub_valid   (dp_mnt_scrub_valid),
      .mnt_dp_scrub_ready   (mnt_dp_scrub_ready),
      .dp_mnt_scrub_addr    (dp_mnt_scrub_addr),
      .mnt_dp_scrub_hold    (mnt_dp_scrub_hold),
      .crg_dp_scrub_load    (crg_dp_scrub_load),
      .crg_dp_scrub_addr    (crg_dp_scrub_addr),
      .dp_crg_scrub_next    (dp_crg_scrub_next),
      .dp_mnt_busy          (dp_mnt_busy),
      .mnt_dp_rd_restart    (mnt_dp_rd_restart),
      .dp_crg_ecc_sbe       (dp_crg_ecc_sbe),
      .dp_crg_ecc_dbe       (dp_crg_ecc_dbe),
      .dp_crg_ecc_addr      (dp_crg_ecc_addr),
      .dp_crg_scrub_fix     (dp_crg_scrub_fix),
      .dp_crg_rd_fault      (dp_crg_rd_fault),
      .dp_crg_rd_beat       (dp_crg_rd_beat),
      .dp_crg_wr_beat       (dp_crg_wr_beat)
  );

  // test state
  int cycle;
  int checks;
  int errors;
  int ready_percent;
  int op_percent;
  bit generate_ops;
  bit scrub_phase;
  bit directed;
  bit beat1_due;

  // write buffer model
  beat_t wb_data[2*Lines];
  bmask_t wb_mask[2*Lines];
  logic [7:0] wb_poison[2*Lines];
  logic [7:0] wb_unknown[2*Lines];
  int line_pins[Lines];
  bit line_pending[Lines];
  bit line_written[Lines];
  bit line_writing[Lines];

  // dram model
  beat_t dram[int];
  line_addr_t address_pool[AddressPool];

  // stand-in queues
  Op column_queue[$];
  Op fwd_queue[$];
  Op rmw_queue[$];
  Expect expected[int];
  upstream_beat_t upstream_queue[$];
  bit tag_busy[NUM_TAGS];
  int taken_tag;
  log_t log_queue[$];
  int drained_queue[$];
  line_addr_t scrub_fix_queue[$];
  line_addr_t scrub_request_next;
  bit scrub_load_pending;
  line_addr_t scrub_load_value;
  int scrub_loads;
  int scrub_requests;
  int unpins_expected[Lines];

  // phy model
  int next_free_slot;
  beat_t phy_data[int];
  ecc_beat_t phy_ecc[int];
  int rddata_en_expected[int];
  write_check_t write_expected[int];
  int atoms_sent;
  int atoms_counted;
  int fault_logs;
  int scrub_fixes;
  int scrub_fix_logs;
  int stream_fault_mark;
  int restart_watch;
  int restart_beat1;

  // coverage counts
  int started[7];
  int held_wbuf_beats;
  int held_plain_beats;
  int ecc_logs;
  int merge_stalls;

  // held beat
  bit held_valid;
  up_rdata_t held_beat;

  function automatic void fail(string message);
    errors++;
    $display("[%0d] ERROR: %s", cycle, message);
  endfunction

  function automatic void check(bit condition, string message);
    checks++;
    if (!condition) fail(message);
  endfunction

  function automatic beat_t random_beat();
    beat_t value;
    for (int word = 0; word < 16; word++) value[32*word+:32] = $urandom();
    return value;
  endfunction

  function automatic bmask_t random_mask();
    bmask_t value;
    value = {$urandom(), $urandom()};
    return value;
  endfunction

  function automatic beat_t dram_beat(line_addr_t addr, int beat);
    int key;
    key = 2 * int'(addr) + beat;
    if (!dram.exists(key)) dram[key] = random_beat();
    return dram[key];
  endfunction

  function automatic beat_t merge_bytes(beat_t base, beat_t over, bmask_t mask);
    beat_t value;
    for (int byte_index = 0; byte_index < BEAT_BYTES; byte_index++) begin
      value[8*byte_index+:8] = mask[byte_index] ? over[8*byte_index+:8] : base[8*byte_index+:8];
    end
    return value;
  endfunction

  function automatic int wb_word(int line, int beat);
    return 2 * line + beat;
  endfunction

  function automatic bit line_full(int line);
    return &wb_mask[wb_word(line, 0)] && &wb_mask[wb_word(line, 1)];
  endfunction

  // error plans: a single-bit or double-bit flip in one word of a beat
  function automatic logic [71:0] single_flip();
    return 72'd1 << ($urandom_range(71, 0));
  endfunction

  function automatic logic [71:0] double_flip();
    int first;
    int second;
    first  = $urandom_range(71, 0);
    second = (first + $urandom_range(71, 1)) % 72;
    return (72'd1 << first) | (72'd1 << second);
  endfunction

  function automatic void plan_errors(Op op, int single_percent, int double_percent);
    if (!ECC_EN) return;
    for (int beat = 0; beat < 2; beat++) begin
      int roll;
      roll = $urandom_range(99, 0);
      if (roll < single_percent) op.flips[beat][$urandom_range(7, 0)] = single_flip();
      else if (roll < single_percent + double_percent)
        op.flips[beat][$urandom_range(7, 0)] = double_flip();
    end
  endfunction

  // expected decode of what the phy returns
  function automatic void decode_plan(Op op);
    for (int beat = 0; beat < 2; beat++) begin
      beat_t original;
      original = dram_beat(op.addr, beat);
      for (int word = 0; word < 8; word++) begin
        logic [63:0] data;
        logic [71:0] codeword;
        logic single;
        logic uncorrectable;
        codeword = {EccModel::check(original[64*word+:64]), original[64*word+:64]} ^
            op.flips[beat][word];
        if (ECC_EN) begin
          EccModel::decode(codeword, data, single, uncorrectable);
        end else begin
          data = codeword[63:0];
          single = 1'b0;
          uncorrectable = 1'b0;
        end
        op.decoded[beat][64*word+:64] = data;
        op.word_double[beat][word] = uncorrectable;
        if (beat < op.fault_from) begin
          op.single_any |= single;
          op.double_any |= uncorrectable;
        end
      end
    end
  endfunction

  function automatic rd_issue_t issue_of(Op op);
    rd_issue_t issue;
    issue = '0;
    issue.kind = op.kind == OpRmw ? TXN_RMW : (op.kind == OpScrub ? TXN_SCRUB : TXN_READ);
    issue.addr = op.addr;
    issue.tag = op.tag;
    issue.wr_line = wbidx_t'(op.line);
    issue.link_valid = op.kind == OpLink;
    issue.link_idx = wbidx_t'(op.line);
    return issue;
  endfunction

  function automatic int free_tag();
    int start;
    start = $urandom_range(NUM_TAGS - 1, 0);
    for (int index = 0; index < NUM_TAGS; index++) begin
      int tag;
      tag = (start + index) % NUM_TAGS;
      if (!tag_busy[tag]) return tag;
    end
    return -1;
  endfunction

  function automatic int pick_line(bit want_full, bit want_partial, bit want_idle);
    int start;
    start = $urandom_range(LinePool - 1, 0);
    for (int index = 0; index < LinePool; index++) begin
      int line;
      line = (start + index) % LinePool;
      if (!line_written[line] || line_writing[line]) continue;
      if (want_full && !line_full(line)) continue;
      if (want_partial && line_full(line)) continue;
      if (want_idle && (line_pending[line] || line_pins[line] != 0)) continue;
      return line;
    end
    return -1;
  endfunction

  function automatic int pick_free_line();
    int start;
    start = $urandom_range(LinePool - 1, 0);
    for (int index = 0; index < LinePool; index++) begin
      int line;
      line = (start + index) % LinePool;
      if (line_writing[line] || line_pending[line] || line_pins[line] != 0) continue;
      return line;
    end
    return -1;
  endfunction

  // stand-in ingress: two beats per write, masks full or random, sometimes coalesced
  function automatic void queue_write(int line, bit full);
    for (int beat = 0; beat < 2; beat++) begin
      upstream_beat_t transfer;
      transfer.line  = line;
      transfer.beat  = beat[0];
      transfer.data  = random_beat();
      transfer.mask  = full ? '1 : random_mask();
      transfer.merge = 1'b0;
      upstream_queue.push_back(transfer);
    end
    if (!full && $urandom_range(2, 0) == 0) begin
      for (int beat = 0; beat < 2; beat++) begin
        upstream_beat_t transfer;
        transfer.line  = line;
        transfer.beat  = beat[0];
        transfer.data  = random_beat();
        transfer.mask  = random_mask() & random_mask();
        transfer.merge = 1'b1;
        upstream_queue.push_back(transfer);
      end
    end
    line_writing[line] = 1'b1;
  endfunction

  function automatic void new_read(int kind, int line, int single_percent, int double_percent);
    Op  op;
    int tag;
    tag = free_tag();
    if (tag < 0) return;
    op = new(kind);
    op.tag = tag_t'(tag);
    op.addr = address_pool[$urandom_range(AddressPool-1, 0)];
    op.line = line;
    plan_errors(op, single_percent, double_percent);
    tag_busy[tag] = 1'b1;
    if (kind != OpRead) line_pins[line]++;
    if (kind == OpForward) fwd_queue.push_back(op);
    else column_queue.push_back(op);
  endfunction

  function automatic void new_rmw(int line, int single_percent, int double_percent);
    Op op;
    op = new(OpRmw);
    op.addr = address_pool[$urandom_range(AddressPool-1, 0)];
    op.line = line;
    plan_errors(op, single_percent, double_percent);
    line_pending[line] = 1'b1;
    column_queue.push_back(op);
  endfunction

  function automatic void new_drain(int line, bit zero);
    Op op;
    op = new(zero ? OpFill : OpDrain);
    op.line = line;
    if (!zero) line_pending[line] = 1'b1;
    column_queue.push_back(op);
  endfunction

  // random traffic generator
  function automatic void generate_traffic();
    int roll;
    int line;
    if (column_queue.size() > 3 || fwd_queue.size() > 2) return;
    if ($urandom_range(99, 0) >= op_percent) return;
    roll = $urandom_range(99, 0);
    if (roll < 30) begin
      new_read(OpRead, 0, 10, 8);
    end else if (roll < 45) begin
      line = pick_line(1'b0, 1'b1, 1'b0);
      if (line >= 0) new_read(OpLink, line, 10, 5);
    end else if (roll < 60) begin
      line = pick_line(1'b1, 1'b0, 1'b0);
      if (line >= 0) new_read(OpForward, line, 0, 0);
    end else if (roll < 70 && ECC_EN) begin
      line = pick_line(1'b0, 1'b1, 1'b1);
      if (line >= 0) new_rmw(line, 10, 25);
    end else if (roll < 88) begin
      line = pick_line(1'b0, 1'b0, 1'b1);
      if (line >= 0 && (!ECC_EN || line_full(line))) new_drain(line, 1'b0);
    end else if (roll < 92 && ECC_EN) begin
      new_drain(0, 1'b1);
    end else if (upstream_queue.size() < 4) begin
      line = pick_free_line();
      if (line >= 0) queue_write(line, $urandom_range(1, 0) == 0);
    end
  endfunction

  // phy read returns, beat k at c + 1 + ceil((RL + s + 2) / 2) + k
  function automatic void phy_schedule(Op op, int slot);
    int latency;
    latency = 1 + (int'(grp_chn_timing.t_rl) + slot + 3) / 2;
    for (int beat = 0; beat < 2; beat++) begin
      beat_t original;
      beat_t data;
      ecc_beat_t ecc;
      int when;
      original = dram_beat(op.addr, beat);
      for (int word = 0; word < 8; word++) begin
        logic [71:0] codeword;
        codeword = {EccModel::check(original[64*word+:64]), original[64*word+:64]} ^
            op.flips[beat][word];
        data[64*word+:64] = codeword[63:0];
        ecc[8*word+:8] = ECC_EN ? codeword[71:64] : 8'h00;
      end
      if (op.drop[beat]) continue;
      when = cycle + latency + beat + op.delay[beat];
      if (beat == 0 && op.stray_at > -100) stray_atom(cycle + latency + op.stray_at);
      if (phy_data.exists(when)) fail($sformatf("phy beat collision at %0d", when));
      phy_data[when] = data;
      phy_ecc[when]  = ecc;
    end
  endfunction

  function automatic void stray_atom(int when);
    phy_data[when] = random_beat();
    phy_ecc[when]  = {$urandom(), $urandom()};
  endfunction

  // start one line on the column bus
  function automatic void column_start();
    Op  op;
    int slot;
    bke_dp_rd_start_valid = 1'b0;
    bke_dp_rd_start       = '0;
    bke_dp_wr_start_valid = 1'b0;
    bke_dp_wr_start_line  = '0;
    bke_dp_wr_start_zero  = 1'b0;
    if (column_queue.size() == 0 || next_free_slot > 2 * cycle + 1) return;
    op = column_queue[0];
    if (op.kind <= OpScrub && dp_bke_rd_block) return;
    if (!directed && $urandom_range(3, 0) == 0) return;
    void'(column_queue.pop_front());
    started[op.kind]++;
    // the first line after a restart returns alone, through its settle cycle
    if (restart_watch == 2 && op.kind <= OpScrub) begin
      check(cycle >= restart_beat1 + 2, $sformatf(
            "line started in cycle %0d behind the first line after a restart, whose beat 1 is due in %0d",
            cycle,
            restart_beat1
            ));
      restart_watch = 0;
    end
    // directed lines start in slot 0 where they can, the case an even RL cannot tell from a shift
    if (next_free_slot > 2 * cycle) slot = 1;
    else if (op.slot_wanted >= 0) slot = op.slot_wanted;
    else slot = directed ? 0 : $urandom_range(1, 0);
    // a line behind a lost beat is flagged if it starts before the recovery ends
    if (op.after_fault && fault_logs == stream_fault_mark) op.fault_from = 0;
    next_free_slot = 2 * cycle + slot + 4;
    if (op.kind <= OpScrub) begin
      bke_dp_rd_start_valid = 1'b1;
      bke_dp_rd_start = issue_of(op);
      bke_dp_rd_start.start_p1 = slot[0];
      decode_plan(op);
      phy_schedule(op, slot);
      if (restart_watch == 1) begin
        restart_beat1 = cycle + 2 + (int'(grp_chn_timing.t_rl) + slot + 3) / 2 + op.delay[1];
        restart_watch = 2;
      end
      rddata_en_expected[cycle+int'(grp_chn_timing.dfi_t_rddata_en)]++;
      rddata_en_expected[cycle+int'(grp_chn_timing.dfi_t_rddata_en)+1]++;
      if (op.kind == OpRead || op.kind == OpLink) begin
        Expect entry;
        entry = new(op, 1'b0);
        expected[int'(op.tag)] = entry;
      end
      if (op.kind == OpRmw) rmw_queue.push_back(op);
      if (op.fault_from == 2 && (op.single_any || op.double_any)) begin
        log_t entry;
        entry.addr = op.addr;
        entry.single = op.single_any;
        entry.uncorrectable = op.double_any;
        log_queue.push_back(entry);
      end
      if (op.kind == OpScrub && op.fault_from == 2 && op.single_any)
        scrub_fix_queue.push_back(op.addr);
    end else begin
      bke_dp_wr_start_valid = 1'b1;
      bke_dp_wr_start_line  = wbidx_t'(op.line);
      bke_dp_wr_start_zero  = op.kind == OpFill;
      for (int beat = 0; beat < 2; beat++) begin
        write_check_t entry;
        entry.line = op.line;
        entry.zero = op.kind == OpFill;
        entry.beat = beat;
        write_expected[cycle+int'(grp_chn_timing.dfi_t_wrdata)+beat] = entry;
      end
      if (op.kind == OpDrain) drained_queue.push_back(op.line);
    end
  endfunction

  // dfi write lanes against the write buffer model
  function automatic void check_write_lanes();
    bit expect_beat;
    expect_beat = write_expected.exists(cycle);
    check(dfi_wrdata_en == expect_beat, $sformatf(
          "dfi_wrdata_en %b, expected %b", dfi_wrdata_en, expect_beat));
    check(dp_crg_wr_beat == dfi_wrdata_en, "write beat count");
    if (!expect_beat || !dfi_wrdata_en) return;
    begin
      write_check_t entry;
      int index;
      entry = write_expected[cycle];
      index = wb_word(entry.line, entry.beat);
      for (int word = 0; word < 8; word++) begin
        logic [63:0] data;
        logic [ 7:0] check_byte;
        data = dfi_wrdata[64*word+:64];
        check_byte = dfi_wrdata_ecc[8*word+:8];
        if (entry.zero) begin
          check(data == '0 && check_byte == '0, "fill word not zero");
        end else if (!ECC_EN) begin
          continue;
        end else if (wb_unknown[index][word]) begin
          check(check_byte == ~EccModel::check(data), $sformatf(
                "line %0d beat %0d word %0d not poisoned", entry.line, entry.beat, word));
        end else begin
          check(data == wb_data[index][64*word+:64], $sformatf(
                "line %0d beat %0d word %0d data %h, expected %h",
                entry.line,
                entry.beat,
                word,
                data,
                wb_data[index][64*word+:64]
                ));
          check(check_byte == (EccModel::check(data) ^ {8{wb_poison[index][word]}}), $sformatf(
                "line %0d beat %0d word %0d check byte %h, poison %b",
                entry.line,
                entry.beat,
                word,
                check_byte,
                wb_poison[index][word]
                ));
        end
      end
      if (ECC_EN || entry.zero) begin
        check(dfi_wrdata_mask == '0, "write mask driven with ECC or fill");
      end else begin
        check(dfi_wrdata_mask == ~wb_mask[index], "write mask");
        check(merge_bytes('0, dfi_wrdata, wb_mask[index]) == merge_bytes(
              '0, wb_data[index], wb_mask[index]), $sformatf(
              "line %0d beat %0d masked data", entry.line, entry.beat));
      end
      if (ECC_EN) check(dfi_wrdata_mask == '0, "mask zero with ECC");
      if (!ECC_EN) check(dfi_wrdata_ecc == '0, "ecc lanes zero without ECC");
    end
    write_expected.delete(cycle);
  endfunction

  // rmw merge applied to the model once the merge is reported
  function automatic void apply_rmw(Op op);
    for (int beat = 0; beat < 2; beat++) begin
      int index;
      index = wb_word(op.line, beat);
      for (int word = 0; word < 8; word++) begin
        bit full;
        full = &wb_mask[index][8*word+:8];
        if (beat >= op.fault_from) begin
          wb_poison[index][word]  = !full;
          wb_unknown[index][word] = !full;
        end else begin
          for (int byte_index = 8 * word; byte_index < 8 * word + 8; byte_index++) begin
            if (!wb_mask[index][byte_index]) begin
              wb_data[index][8*byte_index+:8] = op.decoded[beat][8*byte_index+:8];
            end
          end
          wb_poison[index][word]  = op.word_double[beat][word] && !full;
          wb_unknown[index][word] = 1'b0;
        end
      end
    end
  endfunction

  // upstream read data
  function automatic void check_read_beat();
    Expect entry;
    int tag;
    beat_t expected_data;
    bit expected_error;
    tag = int'(up_rdata.tag);
    if (!expected.exists(tag)) begin
      fail($sformatf("read data for tag %0d with nothing expected", tag));
      return;
    end
    entry = expected[tag];
    if (taken_tag >= 0)
      check(tag == taken_tag, $sformatf("beat of tag %0d between the beats of %0d", tag, taken_tag
            ));
    check(up_rdata.beat == entry.beats_taken[0], $sformatf(
          "tag %0d beat %0d, expected %0d", tag, up_rdata.beat, entry.beats_taken));
    if (entry.from_wbuf) begin
      expected_data  = wb_data[wb_word(entry.op.line, entry.beats_taken)];
      expected_error = 1'b0;
    end else begin
      expected_data = entry.op.decoded[entry.beats_taken];
      if (entry.op.kind == OpLink) begin
        expected_data = merge_bytes(
            expected_data,
            wb_data[wb_word(
                entry.op.line, entry.beats_taken
            )],
            wb_mask[wb_word(
                entry.op.line, entry.beats_taken)]
        );
      end
      expected_error = entry.op.double_any || entry.op.fault_from < 2;
    end
    check(up_rdata.error == expected_error, $sformatf(
          "tag %0d error %b, expected %b", tag, up_rdata.error, expected_error));
    if (entry.op.fault_from == 2) begin
      check(up_rdata.data == expected_data, $sformatf(
            "tag %0d beat %0d data mismatch", tag, entry.beats_taken));
    end
    beat1_due = entry.beats_taken == 0 && !entry.from_wbuf && entry.op.kind == OpRead;
    entry.beats_taken++;
    taken_tag = entry.beats_taken == 2 ? -1 : tag;
    if (entry.beats_taken == 2) begin
      if (entry.op.kind != OpRead) unpins_expected[entry.op.line]++;
      expected.delete(tag);
    end
  endfunction

  // outputs that do not depend on this cycle's inputs
  function automatic void observe();
    // read enable
    begin
      bit expect_enable;
      expect_enable = rddata_en_expected.exists(cycle);
      check(dfi_rddata_en == expect_enable, $sformatf(
            "dfi_rddata_en %b, expected %b", dfi_rddata_en, expect_enable));
      if (expect_enable) rddata_en_expected.delete(cycle);
    end

    check_write_lanes();

    if (dp_crg_rd_beat) atoms_counted++;
    if (dp_crg_rd_fault) fault_logs++;
    if (dp_crg_scrub_fix) scrub_fix_logs++;

    if (dp_ing_drained_valid) begin
      if (drained_queue.size() == 0) begin
        fail("drained with no drain");
      end else begin
        int line;
        line = drained_queue.pop_front();
        check(int'(dp_ing_drained_line) == line, $sformatf(
              "drained line %0d, expected %0d", dp_ing_drained_line, line));
        line_pending[line] = 1'b0;
      end
    end

    if (dp_bke_rmw_done_valid) begin
      if (rmw_queue.size() == 0) begin
        fail("rmw done with no rmw");
      end else begin
        Op op;
        op = rmw_queue.pop_front();
        check(dp_bke_rmw_done_bank == op.addr.bank, "rmw done bank");
        apply_rmw(op);
        begin
          Op drain;
          drain = new(OpDrain);
          drain.line = op.line;
          column_queue.push_front(drain);
        end
      end
    end

    if (dp_crg_ecc_sbe || dp_crg_ecc_dbe) ecc_logs++;
    if (dp_crg_ecc_sbe || dp_crg_ecc_dbe) begin
      if (log_queue.size() == 0) begin
        fail($sformatf("error log for %h with none expected", dp_crg_ecc_addr));
      end else begin
        log_t entry;
        entry = log_queue.pop_front();
        check(
            dp_crg_ecc_addr == entry.addr && dp_crg_ecc_sbe == entry.single
              && dp_crg_ecc_dbe == entry.uncorrectable,
            $sformatf(
            "error log %h %b %b, expected %h %b %b",
            dp_crg_ecc_addr,
            dp_crg_ecc_sbe,
            dp_crg_ecc_dbe,
            entry.addr,
            entry.single,
            entry.uncorrectable
            ));
      end
    end

    if (dp_ing_tag_free_valid) begin
      int tag;
      tag = int'(dp_ing_tag_free);
      check(tag_busy[tag] && !expected.exists(tag), $sformatf("tag %0d freed early or twice", tag));
      tag_busy[tag] = 1'b0;
    end

    if (dp_ing_unpin_valid) begin
      int line;
      line = int'(dp_ing_unpin_line);
      check(unpins_expected[line] > 0, $sformatf("unexpected unpin of line %0d", line));
      unpins_expected[line]--;
      line_pins[line]--;
    end

    // a plain read's beat 1 follows its beat 0 at once
    if (beat1_due) check(up_rdata_valid && up_rdata.beat, "plain read beat 1 not back to back");

    // next patrol address read back
    if (ECC_EN) begin
      line_addr_t next_expected;
      if (!dp_mnt_scrub_valid) next_expected = scrub_request_next;
      else if (scrub_load_pending) next_expected = scrub_load_value;
      else next_expected = scrub_request_next + 1'b1;
      check(dp_crg_scrub_next == next_expected, $sformatf(
            "next scrub address %h, expected %h", dp_crg_scrub_next, next_expected));
    end

    // a stalled beat stays put
    if (held_valid) begin
      check(up_rdata_valid && up_rdata == held_beat, "read beat changed under a stall");
    end
  endfunction

  // inputs for this cycle
  function automatic void drive();
    up_rdata_ready = $urandom_range(99, 0) < ready_percent;

    // phy
    dfi_rddata_valid = phy_data.exists(cycle);
    dfi_rddata = dfi_rddata_valid ? phy_data[cycle] : random_beat();
    dfi_rddata_ecc = dfi_rddata_valid ? phy_ecc[cycle] : '0;
    if (dfi_rddata_valid) begin
      atoms_sent++;
      phy_data.delete(cycle);
      phy_ecc.delete(cycle);
    end

    if (generate_ops) generate_traffic();
    column_start();

    // upstream write beats
    ing_dp_wr_valid = upstream_queue.size() > 0 && $urandom_range(3, 0) != 0;
    if (upstream_queue.size() > 0) begin
      ing_dp_wr_line  = wbidx_t'(upstream_queue[0].line);
      ing_dp_wr_beat  = upstream_queue[0].beat;
      ing_dp_wr_data  = upstream_queue[0].data;
      ing_dp_wr_mask  = upstream_queue[0].mask;
      ing_dp_wr_merge = upstream_queue[0].merge;
    end

    // forwarded reads
    ing_dp_fwd_valid = fwd_queue.size() > 0;
    ing_dp_fwd = '0;
    if (fwd_queue.size() > 0) begin
      ing_dp_fwd.tag = fwd_queue[0].tag;
      ing_dp_fwd.from_wbuf = 1'b1;
      ing_dp_fwd.line = wbidx_t'(fwd_queue[0].line);
    end

    mnt_dp_scrub_ready = scrub_phase && $urandom_range(3, 0) == 0;
    crg_dp_scrub_load  = scrub_phase && $urandom_range(199, 0) == 0;
    crg_dp_scrub_addr  = line_addr_t'($urandom());
    ing_dp_scrub_ready = $urandom_range(3, 0) != 0;
  endfunction

  // handshakes once the inputs have settled
  function automatic void handshakes();
    beat1_due = 1'b0;
    if (up_rdata_valid && up_rdata_ready) check_read_beat();
    held_valid = up_rdata_valid && !up_rdata_ready;
    held_beat  = up_rdata;
    if (held_valid && expected.exists(int'(up_rdata.tag))) begin
      if (expected[int'(up_rdata.tag)].from_wbuf || expected[int'(up_rdata.tag)].op.kind == OpLink)
        held_wbuf_beats++;
      else held_plain_beats++;
    end
    if (ing_dp_wr_valid && !dp_ing_wr_ready) merge_stalls++;

    if (ing_dp_wr_valid && dp_ing_wr_ready) begin
      upstream_beat_t transfer;
      int index;
      transfer = upstream_queue.pop_front();
      index = wb_word(transfer.line, int'(transfer.beat));
      wb_data[index] = merge_bytes(wb_data[index], transfer.data, transfer.mask);
      if (transfer.merge) begin
        wb_mask[index] = wb_mask[index] | transfer.mask;
      end else begin
        wb_mask[index] = transfer.mask;
        wb_poison[index] = '0;
        wb_unknown[index] = '0;
      end
      if (transfer.beat && (upstream_queue.size() == 0 || upstream_queue[0].line != transfer.line)) begin
        line_writing[transfer.line] = 1'b0;
        line_written[transfer.line] = 1'b1;
      end
    end

    if (ing_dp_fwd_valid && dp_ing_fwd_ready) begin
      Op op;
      Expect entry;
      op = fwd_queue.pop_front();
      started[OpForward]++;
      entry = new(op, 1'b1);
      expected[int'(op.tag)] = entry;
    end

    // a load moves the next patrol address, and a request already raised keeps its own
    if (crg_dp_scrub_load) begin
      scrub_loads++;
      if (dp_mnt_scrub_valid) begin
        scrub_load_pending = 1'b1;
        scrub_load_value   = crg_dp_scrub_addr;
      end else begin
        scrub_request_next = crg_dp_scrub_addr;
      end
    end

    if (dp_mnt_scrub_valid && mnt_dp_scrub_ready) begin
      Op op;
      check(dp_mnt_scrub_addr == scrub_request_next, $sformatf(
            "scrub address %h, expected %h", dp_mnt_scrub_addr, scrub_request_next));
      scrub_request_next = scrub_load_pending ? scrub_load_value : scrub_request_next + 1'b1;
      scrub_load_pending = 1'b0;
      scrub_requests++;
      op = new(OpScrub);
      op.addr = dp_mnt_scrub_addr;
      plan_errors(op, 40, 20);
      column_queue.push_back(op);
    end

    if (dp_ing_scrub_valid && ing_dp_scrub_ready) begin
      if (scrub_fix_queue.size() == 0) begin
        fail($sformatf("scrub correction for %h with none expected", dp_ing_scrub_addr));
      end else begin
        line_addr_t addr;
        addr = scrub_fix_queue.pop_front();
        check(dp_ing_scrub_addr == addr, $sformatf(
              "scrub correction %h, expected %h", dp_ing_scrub_addr, addr));
      end
      scrub_fixes++;
    end
  endfunction

  // one cycle: outputs, then inputs, then handshakes once the inputs have settled
  bit running;

  always @(negedge clk) begin
    if (running) begin
      observe();
      drive();
      #1ns;
      handshakes();
      cycle++;
    end
  end

  task automatic wait_cycles(int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  function automatic bit idle();
    bit tags_free;
    tags_free = 1'b1;
    for (int tag = 0; tag < NUM_TAGS; tag++) tags_free &= !tag_busy[tag];
    return column_queue.size() == 0 && fwd_queue.size() == 0 && upstream_queue.size() == 0
        && phy_data.size() == 0 && rmw_queue.size() == 0 && drained_queue.size() == 0
        && expected.size() == 0 && tags_free && write_expected.size() == 0
        && rddata_en_expected.size() == 0 && !dp_mnt_busy && !dp_bke_rd_block;
  endfunction

  task automatic wait_idle(string phase);
    int waited;
    waited = 0;
    while (!idle() && waited < HangCycles) begin
      wait_cycles(1);
      waited++;
    end
    if (!idle()) begin
      fail($sformatf(
           "%s: not idle after %0d cycles (column %0d fwd %0d expected %0d rmw %0d)",
           phase,
           HangCycles,
           column_queue.size(),
           fwd_queue.size(),
           expected.size(),
           rmw_queue.size()
           ));
    end
    wait_cycles(4);
    check(log_queue.size() == 0, $sformatf("%s: %0d error logs missing", phase, log_queue.size()));
    check(scrub_fix_queue.size() == 0, $sformatf(
          "%s: %0d scrub corrections missing", phase, scrub_fix_queue.size()));
    for (int line = 0; line < Lines; line++) begin
      check(unpins_expected[line] == 0 && line_pins[line] == 0, $sformatf(
            "%s: line %0d pins %0d unpins owed %0d",
            phase,
            line,
            line_pins[line],
            unpins_expected[line]
            ));
    end
  endtask

  task automatic run_random(string phase, int cycles, int ready, int ops);
    ready_percent = ready;
    op_percent = ops;
    generate_ops = 1'b1;
    wait_cycles(cycles);
    generate_ops  = 1'b0;
    ready_percent = 70;
    wait_idle(phase);
    $display("[%0d] %s done: %0d checks, %0d errors", cycle, phase, checks, errors);
  endtask

  // directed read with a chosen fault
  function automatic Op directed_read(int kind, int line);
    Op  op;
    int tag;
    op = new(kind);
    op.addr = address_pool[$urandom_range(AddressPool-1, 0)];
    op.line = line;
    if (kind == OpRead || kind == OpLink) begin
      tag = free_tag();
      op.tag = tag_t'(tag);
      tag_busy[tag] = 1'b1;
    end
    if (kind == OpLink) line_pins[line]++;
    if (kind == OpRmw) line_pending[line] = 1'b1;
    return op;
  endfunction

  task automatic fault_case(string name, Op ops[$], int expected_faults);
    int faults_before;
    faults_before = fault_logs;
    ready_percent = 80;
    foreach (ops[index]) column_queue.push_back(ops[index]);
    directed = 1'b1;
    wait_idle(name);
    directed = 1'b0;
    check(fault_logs - faults_before == expected_faults, $sformatf(
          "%s: %0d read faults logged, expected %0d",
          name,
          fault_logs - faults_before,
          expected_faults
          ));
    $display("[%0d] %s done: %0d checks, %0d errors", cycle, name, checks, errors);
  endtask

  // write-buffer line of the first line: a partial line for an rmw, none for a read
  function automatic int first_line_of(string name, int kind);
    int line;
    if (kind != OpRmw) return 0;
    line = pick_line(1'b0, 1'b1, 1'b1);
    if (line < 0) fail({name, ": no partial line"});
    return line;
  endfunction

  // A line lost whole, so that the return offset is unknown again.
  task automatic lost_lead_line(string name);
    Op ops[$];
    Op op;
    ops = {};
    op = directed_read(OpRead, 0);
    op.drop[0] = 1'b1;
    op.drop[1] = 1'b1;
    op.fault_from = 0;
    ops.push_back(op);
    fault_case({name, ", lost lead line"}, ops, 1);
  endtask

  // The lines ahead of the lost beat return clean, and every line behind it that started before
  // the recovery ended returns with the error flag.
  task automatic stream_fault(string name, int timeout, int lost_line, int lost_beat, int late = 0,
                              int lines = StreamLines);
    Op ops[$];
    Op op;
    logic [7:0] timeout_saved;
    timeout_saved = grp_chn_cfg.rd_timeout;
    grp_chn_cfg.rd_timeout = 8'(timeout);

    // a slow phy is measured again after a recovery
    if (late > 0) lost_lead_line(name);

    // a clean line first, so the return offset is known
    ops = {};
    op = directed_read(OpRead, 0);
    op.delay[0] = late;
    op.delay[1] = late;
    ops.push_back(op);
    fault_case({name, ", lead line"}, ops, 0);

    ops = {};
    for (int index = 0; index < lines; index++) begin
      op = directed_read(OpRead, 0);
      op.delay[0] = late;
      op.delay[1] = late;
      if (index == lost_line) begin
        op.drop[lost_beat] = 1'b1;
        op.fault_from = lost_beat;
      end else if (index > lost_line) begin
        op.after_fault = 1'b1;
      end
      ops.push_back(op);
    end
    stream_fault_mark = fault_logs;
    fault_case(name, ops, 1);
    grp_chn_cfg.rd_timeout = timeout_saved;
  endtask

  // A training window or a timing-set update restarts the read return with nothing outstanding.
  // The next line returns alone and measures the offset again at the new PHY latency and RL, so a
  // stream behind it runs without a fault.
  task automatic restart_case(string name, int rl, int late_before, int late_after);
    Op ops[$];
    Op op;
    logic [7:0] timeout_saved;
    logic [7:0] rl_saved;
    timeout_saved = grp_chn_cfg.rd_timeout;
    rl_saved = grp_chn_timing.t_rl;
    grp_chn_cfg.rd_timeout = 8'd64;

    // a stream at the old latency with a known offset
    lost_lead_line(name);
    for (int pass = 0; pass < 2; pass++) begin
      ops = {};
      for (int index = 0; index < (pass == 0 ? 1 : StreamLines); index++) begin
        op = directed_read(OpRead, 0);
        op.delay[0] = late_before;
        op.delay[1] = late_before;
        ops.push_back(op);
      end
      fault_case({name, pass == 0 ? ", lead line" : ", stream before"}, ops, 0);
    end

    // the window or update, which may change RL
    @(negedge clk);
    mnt_dp_rd_restart = 1'b1;
    if (rl > 0) grp_chn_timing.t_rl = 8'(rl);
    repeat (3) @(negedge clk);
    mnt_dp_rd_restart = 1'b0;
    restart_watch = 1;

    ops = {};
    for (int index = 0; index < StreamLines; index++) begin
      op = directed_read(OpRead, 0);
      op.delay[0] = late_after;
      op.delay[1] = late_after;
      ops.push_back(op);
    end
    fault_case({name, ", stream after"}, ops, 0);
    check(restart_watch == 0, {name, ": no line followed the first line after the restart"});
    restart_watch = 0;

    // the phy goes back to its usual latency, measured after a lost line
    grp_chn_timing.t_rl = rl_saved;
    lost_lead_line({name, ", back"});
    ops = {};
    ops.push_back(directed_read(OpRead, 0));
    fault_case({name, ", back, lead line"}, ops, 0);
    grp_chn_cfg.rd_timeout = timeout_saved;
  endtask

  // The first line after a recovery, with a stream right behind it. The lines behind it wait
  // until its beat 0 is in, so a lost beat is a fault at that line.
  task automatic first_line_fault(string name, int timeout, bit [1:0] lost, int kind = OpRead);
    Op ops[$];
    Op op;
    int line;
    logic [7:0] timeout_saved;
    timeout_saved = grp_chn_cfg.rd_timeout;
    grp_chn_cfg.rd_timeout = 8'(timeout);

    lost_lead_line(name);

    line = first_line_of(name, kind);
    if (line < 0) return;
    ops = {};
    for (int index = 0; index < StreamLines; index++) begin
      op = directed_read(index == 0 ? kind : OpRead, index == 0 ? line : 0);
      if (index == 0) begin
        op.drop[0] = lost[0];
        op.drop[1] = lost[1];
        op.fault_from = lost[0] ? 0 : 1;
      end else begin
        op.after_fault = 1'b1;
      end
      ops.push_back(op);
    end
    stream_fault_mark = fault_logs;
    fault_case(name, ops, 1);
    grp_chn_cfg.rd_timeout = timeout_saved;
  endtask

  // A stray beat right ahead of the first line, which comes late inside the window, would pass
  // for its beat 0. The line completes with the error flag, or poisoned for an rmw.
  task automatic first_line_stray(string name, int kind);
    Op ops[$];
    Op op;
    int line;
    logic [7:0] timeout_saved;
    timeout_saved = grp_chn_cfg.rd_timeout;
    grp_chn_cfg.rd_timeout = 8'd64;

    lost_lead_line(name);

    line = first_line_of(name, kind);
    if (line < 0) return;
    ops = {};
    op = directed_read(kind, line);
    op.delay[0] = 3;
    op.delay[1] = 3;
    op.stray_at = 2;
    op.fault_from = 0;
    ops.push_back(op);
    for (int index = 1; index < StreamLines; index++) begin
      op = directed_read(OpRead, 0);
      op.after_fault = 1'b1;
      ops.push_back(op);
    end
    stream_fault_mark = fault_logs;
    fault_case(name, ops, 1);
    grp_chn_cfg.rd_timeout = timeout_saved;
  endtask

  // A slow phy's first line is caught by an early stray beat. Its own beats come after the
  // shortest wait and must be dropped, not taken for the next line's.
  task automatic slow_first_line_fault(string name);
    Op ops[$];
    Op op;
    logic [7:0] timeout_saved;
    timeout_saved = grp_chn_cfg.rd_timeout;
    grp_chn_cfg.rd_timeout = 8'd64;

    lost_lead_line(name);

    ops = {};
    op = directed_read(OpRead, 0);
    op.delay[0] = 30;
    op.delay[1] = 30;
    op.stray_at = -2;
    op.fault_from = 0;
    ops.push_back(op);
    for (int index = 1; index < 4; index++) begin
      op = directed_read(OpRead, 0);
      op.delay[0] = 30;
      op.delay[1] = 30;
      op.after_fault = 1'b1;
      ops.push_back(op);
    end
    stream_fault_mark = fault_logs;
    fault_case(name, ops, 1);
    grp_chn_cfg.rd_timeout = timeout_saved;
  endtask

  task automatic fault_tests();
    Op ops[$];
    Op op;
    int line;
    int faults_before;

    // dropped atom: the second line's beat 0 is lost, the first still returns clean
    ops = {};
    op  = directed_read(OpRead, 0);
    ops.push_back(op);
    op = directed_read(OpRead, 0);
    op.drop[0] = 1'b1;
    op.fault_from = 0;
    ops.push_back(op);
    op = directed_read(OpRead, 0);
    op.fault_from = 0;
    ops.push_back(op);
    fault_case("dropped atom", ops, 1);

    // late atom: beat 1 arrives three cycles late and is dropped
    ops = {};
    op  = directed_read(OpRead, 0);
    ops.push_back(op);
    op = directed_read(OpRead, 0);
    op.delay[1] = 3;
    op.fault_from = 1;
    ops.push_back(op);
    fault_case("late atom", ops, 1);

    // nothing comes back
    ops = {};
    op = directed_read(OpRead, 0);
    op.drop[0] = 1'b1;
    op.drop[1] = 1'b1;
    op.fault_from = 0;
    ops.push_back(op);
    fault_case("lost line", ops, 1);

    // stray atom on an idle channel, then a clean read
    faults_before = fault_logs;
    stray_atom(cycle + 3);
    wait_cycles(2 * int'(grp_chn_timing.dfi_t_rdlat_max) + 10);
    check(fault_logs - faults_before == 1, "stray atom: one read fault logged");
    ops = {};
    op  = directed_read(OpRead, 0);
    ops.push_back(op);
    fault_case("stray atom", ops, 0);

    // two early atoms would pass for a whole line: the first is stray, and the read completes with
    // the error flag
    ops = {};
    op = directed_read(OpRead, 0);
    op.fault_from = 0;
    ops.push_back(op);
    stray_atom(cycle + 4);
    stray_atom(cycle + 5);
    fault_case("early atom", ops, 1);

    // a line one cycle late or early is a fault in either start slot
    for (int slot = 0; slot < 2; slot++) begin
      for (int shift = -1; shift <= 1; shift += 2) begin
        ops = {};
        op = directed_read(OpRead, 0);
        op.slot_wanted = slot;
        op.delay[0] = shift;
        op.delay[1] = shift;
        op.fault_from = 0;
        ops.push_back(op);
        fault_case($sformatf("line %0d cycle from slot %0d", shift, slot), ops, 1);
      end
    end

    // a beat lost inside a saturating stream, with a tight and a wide return window
    stream_fault("stream, beat 0 lost", 0, 5, 0);
    stream_fault("stream, beat 1 lost", 0, 4, 1);
    stream_fault("stream, beat 0 lost, wide window", 64, 6, 0);
    stream_fault("stream, beat 1 lost, wide window", 64, 3, 1);

    // a phy that returns every line 30 cycles late, so lines issued just before the fault still
    // return after the shortest wait
    stream_fault("stream, beat 0 lost, slow phy", 64, 2, 0, 30, 40);
    stream_fault("stream, beat 1 lost, slow phy", 64, 5, 1, 30, 40);

    slow_first_line_fault("slow first line, early stray beat");

    // the same at the first line after a recovery
    first_line_fault("first line, beat 0 lost, wide window", 64, 2'b01);
    first_line_fault("first line, beat 1 lost, wide window", 64, 2'b10);
    first_line_fault("first line, both beats lost, wide window", 64, 2'b11);
    first_line_fault("first line, beat 0 lost, narrow window", 8, 2'b01);
    first_line_fault("first line, beat 0 lost, tight window", 0, 2'b01);
    first_line_stray("first line, stray beat ahead", OpRead);

    // the offset is measured again after a training window and after a timing-set update
    restart_case("training window, slower phy", 0, 3, 11);
    restart_case("training window, faster phy", 0, 20, 0);
    restart_case("update to an even RL", int'(grp_chn_timing.t_rl) + 1, 5, 2);
    restart_case("update to a shorter RL", int'(grp_chn_timing.t_rl) - 1, 2, 7);

    if (!ECC_EN) return;

    // rmw and scrub caught by a fault: the rmw poisons beat 1, the scrub read is dropped
    line = pick_line(1'b0, 1'b1, 1'b1);
    if (line < 0) begin
      fail("no partial line for the rmw fault case");
      return;
    end
    ops = {};
    op = directed_read(OpRmw, line);
    op.drop[1] = 1'b1;
    op.fault_from = 1;
    ops.push_back(op);
    op = directed_read(OpScrub, 0);
    op.flips[0][3] = 72'd1 << 9;
    op.fault_from = 0;
    ops.push_back(op);
    op = directed_read(OpRead, 0);
    op.fault_from = 0;
    ops.push_back(op);
    fault_case("rmw fault", ops, 1);

    if (ECC_EN) begin
      first_line_stray("first rmw line, stray beat ahead", OpRmw);
      first_line_fault("first rmw line, beat 0 lost, wide window", 64, 2'b01, OpRmw);
    end
  endtask

  // rmw with a double-bit error in a word the write does not cover
  task automatic rmw_double_test();
    Op  op;
    int line;
    int word;
    line = pick_line(1'b0, 1'b1, 1'b1);
    if (line < 0) begin
      fail("no partial line for the rmw double-bit case");
      return;
    end
    word = -1;
    for (int index = 0; index < 8; index++) begin
      if (!(&wb_mask[wb_word(line, 0)][8*index+:8])) word = index;
    end
    op = directed_read(OpRmw, line);
    op.flips[0][word<0?0 : word] = (72'd1 << 5) | (72'd1 << 40);
    op.flips[1][2] = 72'd1 << 17;
    column_queue.push_back(op);
    wait_idle("rmw double-bit");
    check(word < 0 || wb_poison[wb_word(line, 0)][word], "rmw double-bit: word not poisoned");
    $display("[%0d] rmw double-bit done: %0d checks, %0d errors", cycle, checks, errors);
  endtask

  // patrol scrubber: requests at the interval, corrections for single-bit errors
  // core reset in the middle of traffic, then writes and reads from the first cycle after it
  task automatic reset_test();
    ready_percent = 50;
    op_percent = 80;
    generate_ops = 1'b1;
    wait_cycles(500);
    generate_ops = 1'b0;
    @(negedge clk);
    running = 1'b0;
    rst_n = 1'b0;
    // the bank engine is reset with the datapath
    bke_dp_rd_start_valid = 1'b0;
    bke_dp_wr_start_valid = 1'b0;
    #1ns;
    check(
        !dp_ing_wr_ready && !dp_ing_fwd_ready && !up_rdata_valid && !dfi_wrdata_en
          && !dfi_rddata_en && !dp_bke_rd_block && !dp_mnt_busy && !dp_bke_rmw_done_valid
          && !dp_ing_drained_valid && !dp_ing_tag_free_valid && !dp_mnt_scrub_valid
          && !dp_ing_scrub_valid,
        $sformatf(
        "outputs idle in reset: %b",
        {
          dp_ing_wr_ready,
          dp_ing_fwd_ready,
          up_rdata_valid,
          dfi_wrdata_en,
          dfi_rddata_en,
          dp_bke_rd_block,
          dp_mnt_busy,
          dp_bke_rmw_done_valid,
          dp_ing_drained_valid,
          dp_ing_tag_free_valid,
          dp_mnt_scrub_valid,
          dp_ing_scrub_valid
        }
        ));

    // Everything in flight is abandoned, and every line must be written again.
    column_queue.delete();
    fwd_queue.delete();
    rmw_queue.delete();
    expected.delete();
    upstream_queue.delete();
    log_queue.delete();
    drained_queue.delete();
    scrub_fix_queue.delete();
    phy_data.delete();
    phy_ecc.delete();
    rddata_en_expected.delete();
    write_expected.delete();
    for (int tag = 0; tag < NUM_TAGS; tag++) tag_busy[tag] = 1'b0;
    for (int line = 0; line < Lines; line++) begin
      line_pins[line] = 0;
      line_pending[line] = 1'b0;
      line_written[line] = 1'b0;
      line_writing[line] = 1'b0;
      unpins_expected[line] = 0;
    end
    taken_tag = -1;
    held_valid = 1'b0;
    beat1_due = 1'b0;
    scrub_request_next = '0;
    scrub_load_pending = 1'b0;
    crg_dp_scrub_load = 1'b0;
    atoms_counted = atoms_sent;
    ing_dp_wr_valid = 1'b0;
    ing_dp_fwd_valid = 1'b0;
    bke_dp_rd_start_valid = 1'b0;
    bke_dp_wr_start_valid = 1'b0;
    dfi_rddata_valid = 1'b0;
    up_rdata_ready = 1'b1;
    repeat (3) @(negedge clk);
    #1ns;
    check(!dp_ing_wr_ready && !dp_ing_fwd_ready, "ready low in reset");

    // release, with a write and a read waiting for the first cycle
    for (int line = 0; line < LinePool; line++) queue_write(line, line % 2 == 0);
    new_read(OpRead, 0, 0, 0);
    @(posedge clk);
    rst_n   = 1'b1;
    running = 1'b1;
    wait_idle("reset fill");
    run_random("after reset", 1500, 60, 70);
  endtask

  task automatic scrub_test();
    int requests;
    int request_mark;
    grp_chn_cfg.scrub_en = 1'b1;
    grp_chn_cfg.scrub_interval = 16'd40;
    scrub_phase = 1'b1;
    wait_cycles(1500);

    // nothing new is asked for while held
    mnt_dp_scrub_hold = 1'b1;
    wait_cycles(4);
    request_mark = scrub_requests;
    wait_cycles(200);
    check(scrub_requests - request_mark <= 1, "scrub requests while held");
    mnt_dp_scrub_hold = 1'b0;
    grp_chn_cfg.scrub_en = 1'b0;
    wait_cycles(100);
    scrub_phase = 1'b0;
    wait_idle("scrub");
    requests = scrub_requests;
    check(requests > 20, $sformatf("scrub: only %0d requests", requests));
    check(scrub_loads > 2, $sformatf("scrub: only %0d address loads", scrub_loads));
    check(scrub_fixes > 0 && scrub_fix_logs == scrub_fixes, $sformatf(
          "scrub: %0d corrections, %0d logged", scrub_fixes, scrub_fix_logs));
    $display("[%0d] scrub done: %0d requests, %0d corrections, %0d checks, %0d errors", cycle,
             requests, scrub_fixes, checks, errors);
  endtask

  initial begin
    int unsigned seed;
    int value;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    checks = 0;
    errors = 0;
    running = 1'b0;
    cycle = 0;
    taken_tag = -1;
    held_valid = 1'b0;
    atoms_sent = 0;
    held_wbuf_beats = 0;
    held_plain_beats = 0;
    ecc_logs = 0;
    merge_stalls = 0;
    foreach (started[kind]) started[kind] = 0;
    atoms_counted = 0;
    fault_logs = 0;
    scrub_fixes = 0;
    scrub_fix_logs = 0;
    stream_fault_mark = 0;
    restart_watch = 0;
    restart_beat1 = 0;
    mnt_dp_rd_restart = 1'b0;
    scrub_load_pending = 1'b0;
    scrub_load_value = '0;
    scrub_loads = 0;
    scrub_requests = 0;
    next_free_slot = 0;
    scrub_request_next = '0;
    generate_ops = 1'b0;
    scrub_phase = 1'b0;
    directed = 1'b0;
    beat1_due = 1'b0;
    ready_percent = 100;
    op_percent = 50;

    grp_chn_timing = TIMING_DEFAULT;
    grp_chn_cfg = CTRL_CFG_DEFAULT;
    grp_chn_cfg.rd_timeout = 8'd0;
    if ($value$plusargs("rl=%d", value)) grp_chn_timing.t_rl = 8'(value);
    if ($value$plusargs("timeout=%d", value)) grp_chn_cfg.rd_timeout = 8'(value);
    if ($value$plusargs("wrdata=%d", value)) grp_chn_timing.dfi_t_wrdata = 5'(value);
    if ($value$plusargs("rddata_en=%d", value)) grp_chn_timing.dfi_t_rddata_en = 5'(value);
    grp_chn_cfg.scrub_en = 1'b0;

    for (int index = 0; index < AddressPool; index++) begin
      address_pool[index] = line_addr_t'({$urandom(), $urandom()});
    end
    for (int line = 0; line < Lines; line++) begin
      line_pins[line] = 0;
      line_pending[line] = 1'b0;
      line_written[line] = 1'b0;
      line_writing[line] = 1'b0;
      unpins_expected[line] = 0;
    end
    for (int tag = 0; tag < NUM_TAGS; tag++) tag_busy[tag] = 1'b0;

    up_rdata_ready = 1'b0;
    dfi_rddata_valid = 1'b0;
    dfi_rddata = '0;
    dfi_rddata_ecc = '0;
    ing_dp_wr_valid = 1'b0;
    ing_dp_wr_line = '0;
    ing_dp_wr_beat = 1'b0;
    ing_dp_wr_data = '0;
    ing_dp_wr_mask = '0;
    ing_dp_wr_merge = 1'b0;
    ing_dp_fwd_valid = 1'b0;
    ing_dp_fwd = '0;
    ing_dp_scrub_ready = 1'b0;
    bke_dp_wr_start_valid = 1'b0;
    bke_dp_wr_start_line = '0;
    bke_dp_wr_start_zero = 1'b0;
    bke_dp_rd_start_valid = 1'b0;
    bke_dp_rd_start = '0;
    mnt_dp_scrub_ready = 1'b0;
    mnt_dp_scrub_hold = 1'b0;
    crg_dp_scrub_load = 1'b0;
    crg_dp_scrub_addr = '0;

    // a falling edge, so the asynchronous reset acts from a random start state
    rst_n = 1'b1;
    #1ns;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    check(!dp_ing_wr_ready && !dp_ing_fwd_ready, "ready low in reset");
    rst_n   = 1'b1;
    running = 1'b1;

    // fill the line pool, half full and half partial
    for (int line = 0; line < LinePool; line++) queue_write(line, line % 2 == 0);
    ready_percent = 100;
    wait_idle("fill");

    run_random("plain traffic", 3000, 100, 60);
    run_random("stalls", 4000, 40, 70);
    run_random("heavy stalls", 3000, 15, 80);
    if (ECC_EN) rmw_double_test();
    if (!$test$plusargs("nofaults")) fault_tests();
    if (ECC_EN) scrub_test();
    run_random("after faults", 2000, 50, 60);
    reset_test();

    check(atoms_counted == atoms_sent, $sformatf(
          "read beats counted %0d, sent %0d", atoms_counted, atoms_sent));
    $display("lines: %0d read, %0d linked, %0d forwarded, %0d rmw, %0d scrub, %0d drain, %0d fill",
             started[OpRead], started[OpLink], started[OpForward], started[OpRmw],
             started[OpScrub], started[OpDrain], started[OpFill]);
    $display(
        "stalled beats: %0d from the write buffer, %0d plain; %0d error logs, %0d merge stalls",
        held_wbuf_beats, held_plain_beats, ecc_logs, merge_stalls);
    check(held_wbuf_beats > 100 && started[OpLink] > 100 && started[OpForward] > 100,
          "stalled write-buffer beats, linked and forwarded reads all exercised");
    check(!ECC_EN || (started[OpRmw] > 50 && ecc_logs > 50 && merge_stalls > 0),
          "rmw merges and error logs exercised");
    if (errors == 0 && checks > 0) begin
      $display("PASS: %0d checks", checks);
    end else begin
      $fatal(1, "FAIL: %0d errors in %0d checks", errors, checks);
    end
    $finish;
  end

endmodule
