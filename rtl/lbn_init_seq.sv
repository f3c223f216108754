module lbn_init_seq
  import lbn_pkg::*;
#(
    parameter bit ECC_EN = 1'b1
) (
    input logic clk,
    input logic rst_n,

    input timing_t        grp_chn_timing,
    input logic    [16:0] grp_chn_fill_rows,
    input logic           grp_chn_clk_ready,
    input logic           pwr_ini_tset_load,
    input logic           pwr_ini_mrw_en,

    // phy and device reset
    output logic dfi_reset_n,
    output logic dfi_init_start,
    input  logic dfi_init_complete,

    // mode-register writes
    output logic     ini_bke_cmd_valid,
    input  logic     bke_ini_cmd_ready,
    output mnt_cmd_t ini_bke_cmd,

    // fill writes
    output logic      ini_bke_adm_valid,
    input  logic      bke_ini_adm_ready,
    output bq_entry_t ini_bke_adm,
    input  logic      bke_mnt_idle,

    // progress
    output logic ini_mnt_mrw_done,
    output logic ini_mnt_done,
    output logic ini_pwr_tset_busy
);

  // device waits in controller cycles (900 tCK and 1800 tCK)
  localparam int unsigned ResetLowCycles = 450;
  localparam int unsigned ResetHighCycles = 900;
  localparam int unsigned WaitW = 10;
  localparam int unsigned NumMrw = 5;

  typedef enum logic [2:0] {
    INIT_PHY   = 3'd0,
    INIT_RESET = 3'd1,
    INIT_WAIT  = 3'd2,
    INIT_MRW   = 3'd3,
    INIT_FILL  = 3'd4,
    INIT_DRAIN = 3'd5,
    INIT_DONE  = 3'd6
  } init_state_e;

  init_state_e state_q;
  init_state_e state_d;
  logic [WaitW-1:0] wait_q;
  logic [WaitW-1:0] wait_d;
  logic [2:0] mrw_idx_q;
  logic [2:0] mrw_idx_d;
  logic reset_n_q;
  logic reset_n_d;

  // fill position, bank fastest so that every bank works in parallel
  logic [16:0] fill_rows;
  row_t fill_last_row_q;
  row_t fill_row_q;
  lcol_t fill_col_q;
  bank_t fill_bank_q;
  logic fill_load;
  logic fill_step;
  logic fill_last;

  assign fill_rows = grp_chn_fill_rows[16] ? 17'h10000 : grp_chn_fill_rows;

  // latency registers last written, and those an update still has to write
  localparam int unsigned NumKept = 3;

  logic [NumKept-1:0][7:0] kept_q;
  logic [NumKept-1:0][7:0] kept_new;
  logic [NumKept-1:0] update_mask_q;
  logic [NumKept-1:0] update_mask_d;
  logic [NumKept-1:0] update_first;
  logic [2:0] update_idx;
  logic update_valid;

  // A switch loads its set in self-refresh, so the writes wait for the
  // power unit to open them after the exit.
  assign kept_new = {grp_chn_timing.t_wr, grp_chn_timing.t_wl, grp_chn_timing.t_rl};
  assign update_valid = (state_q == INIT_DONE) && (update_mask_q != '0) && pwr_ini_mrw_en;

  // lowest pending register first, which is the order MR_RL, MR_WL, MR_WR
  always_comb begin
    update_idx = 3'd2;
    if (update_mask_q[0]) begin
      update_idx = 3'd0;
    end else if (update_mask_q[1]) begin
      update_idx = 3'd1;
    end
  end

  assign update_first = NumKept'(1) << update_idx;

  // mode-register values
  logic [2:0] mrw_sel;
  logic [7:0] mrw_addr;
  logic [7:0] mrw_value;
  logic mrw_take;

  assign mrw_sel = (state_q == INIT_MRW) ? mrw_idx_q : update_idx;

  always_comb begin
    case (mrw_sel)
      3'd0: begin
        mrw_addr  = MR_RL;
        mrw_value = grp_chn_timing.t_rl;
      end
      3'd1: begin
        mrw_addr  = MR_WL;
        mrw_value = grp_chn_timing.t_wl;
      end
      3'd2: begin
        mrw_addr  = MR_WR;
        mrw_value = grp_chn_timing.t_wr;
      end
      3'd3: begin
        mrw_addr = MR_DATA;
        mrw_value = '0;
        mrw_value[MR_DATA_DM_BIT] = !ECC_EN;
        mrw_value[MR_DATA_ECC_BIT] = ECC_EN;
      end
      default: begin
        mrw_addr  = MR_REF;
        mrw_value = '0;
      end
    endcase
  end

  always_comb begin
    ini_bke_cmd       = '0;
    ini_bke_cmd.op    = ROW_MRW;
    ini_bke_cmd.arg   = {mrw_addr, mrw_value};
    ini_bke_cmd_valid = (state_q == INIT_MRW) || update_valid;
  end

  assign mrw_take = ini_bke_cmd_valid && bke_ini_cmd_ready;

  always_comb begin
    update_mask_d = update_mask_q;
    if (pwr_ini_tset_load) begin
      for (int index = 0; index < NumKept; index++) begin
        update_mask_d[index] = kept_new[index] != kept_q[index];
      end
    end else if (update_valid && bke_ini_cmd_ready) begin
      update_mask_d = update_mask_q & ~update_first;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kept_q        <= '0;
      update_mask_q <= '0;
    end else begin
      update_mask_q <= update_mask_d;
      if (mrw_take && mrw_sel < 3'(NumKept)) begin
        kept_q[mrw_sel[1:0]] <= mrw_value;
      end
    end
  end

  always_comb begin
    ini_bke_adm           = '0;
    ini_bke_adm.kind      = TXN_FILL;
    ini_bke_adm.addr.row  = fill_row_q;
    ini_bke_adm.addr.bank = fill_bank_q;
    ini_bke_adm.addr.col  = fill_col_q;
    ini_bke_adm_valid     = (state_q == INIT_FILL);
  end

  assign fill_step = ini_bke_adm_valid && bke_ini_adm_ready;
  assign fill_last = (fill_bank_q == bank_t'(NUM_BANKS - 1)) && (fill_col_q == '1)
      && (fill_row_q == fill_last_row_q);

  // sequence
  always_comb begin
    state_d   = state_q;
    wait_d    = wait_q;
    mrw_idx_d = mrw_idx_q;
    reset_n_d = reset_n_q;
    fill_load = 1'b0;

    case (state_q)
      // the clock may still change until the group reports it ready
      INIT_PHY: begin
        if (dfi_init_complete && grp_chn_clk_ready) begin
          state_d = INIT_RESET;
          wait_d  = WaitW'(ResetLowCycles - 1);
        end
      end

      INIT_RESET: begin
        if (wait_q == '0) begin
          state_d   = INIT_WAIT;
          wait_d    = WaitW'(ResetHighCycles - 1);
          reset_n_d = 1'b1;
        end else begin
          wait_d = wait_q - 1'b1;
        end
      end

      INIT_WAIT: begin
        if (wait_q == '0) begin
          state_d = INIT_MRW;
        end else begin
          wait_d = wait_q - 1'b1;
        end
      end

      INIT_MRW: begin
        if (bke_ini_cmd_ready) begin
          mrw_idx_d = mrw_idx_q + 1'b1;
          if (mrw_idx_q == 3'(NumMrw - 1)) begin
            fill_load = 1'b1;
            state_d   = (ECC_EN && fill_rows != '0) ? INIT_FILL : INIT_DONE;
          end
        end
      end

      INIT_FILL: begin
        if (fill_step && fill_last) begin
          state_d = INIT_DRAIN;
        end
      end

      // Fill lines are read from write-buffer line 31, which a scrub correction may
      // overwrite once the channel runs, so every fill line must have gone out first.
      INIT_DRAIN: begin
        if (bke_mnt_idle) begin
          state_d = INIT_DONE;
        end
      end

      default: ;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q   <= INIT_PHY;
      wait_q    <= '0;
      mrw_idx_q <= '0;
      reset_n_q <= 1'b0;
    end else begin
      state_q   <= state_d;
      wait_q    <= wait_d;
      mrw_idx_q <= mrw_idx_d;
      reset_n_q <= reset_n_d;
    end
  end

  // the row count is sampled when the fill starts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_last_row_q <= '0;
      fill_row_q      <= '0;
      fill_col_q      <= '0;
      fill_bank_q     <= '0;
    end else if (fill_load) begin
      fill_last_row_q <= row_t'(fill_rows - 17'd1);
      fill_row_q      <= '0;
      fill_col_q      <= '0;
      fill_bank_q     <= '0;
    end else if (fill_step) begin
      fill_bank_q <= fill_bank_q + 1'b1;
      if (fill_bank_q == bank_t'(NUM_BANKS - 1)) begin
        fill_col_q <= fill_col_q + 1'b1;
        if (fill_col_q == '1) begin
          fill_row_q <= fill_row_q + 1'b1;
        end
      end
    end
  end

  assign dfi_reset_n = reset_n_q;
  assign dfi_init_start = (state_q == INIT_PHY);
  assign ini_mnt_mrw_done = (state_q == INIT_FILL) || (state_q == INIT_DRAIN) || (state_q == INIT_DONE);
  assign ini_mnt_done = (state_q == INIT_DONE);
  assign ini_pwr_tset_busy = update_mask_d != '0;

endmodule
