module bqk_lms_mode_formal_tb;
  import bqk_pkg::*;
  import bqk_lms_pkg::*;

  localparam int unsigned LANES = 140;
  localparam int unsigned SYMBOLS = symbols(LANES);
  localparam int unsigned CYCLES = 40000;
  localparam int unsigned PHASE_CYCLES = 400;

  // STIMULUS
  logic                               clk = 1'b0;
  logic                               rst_n;
  logic                               soft_rst;
  logic                               early_valid;
  logic                               valid;
  logic                               apply;
  logic                               qam64;
  logic     [  MSE_W-1:0]             mse;
  lms_cfg_t                           cfg;
  logic     [SYMBOLS-1:0][SOFT_W-1:0] z_i;
  logic     [SYMBOLS-1:0][SOFT_W-1:0] z_q;

  always #1 clk = ~clk;

  bqk_lms_mode_formal #(
      .LANES(LANES)
  ) harness (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_soft_rst   (soft_rst),
      .i_z_i        (z_i),
      .i_z_q        (z_q),
      .i_early_valid(early_valid),
      .i_valid      (valid),
      .i_apply      (apply),
      .i_qam64      (qam64),
      .i_mse        (mse),
      .i_cfg        (cfg)
  );

  function automatic logic chance(input int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  // EVENT COUNTS
  int unsigned mse_k_changes = 0;
  int unsigned power_changes = 0;
  int unsigned returns = 0;
  int unsigned changes_at_hold_end = 0;
  int unsigned held_blocks = 0;
  int unsigned resets = 0;

  always @(posedge clk) begin
    if (rst_n && !soft_rst) begin
      mse_k_changes <= mse_k_changes + int'(harness.change_by_mse_k);
      power_changes <= power_changes + int'(harness.change_by_power);
      returns <= returns + int'(harness.returning);
      changes_at_hold_end <= changes_at_hold_end
          + int'(harness.change_by_mse_k && harness.loaded_r
                 && harness.since_start_r == harness.length_r);
      held_blocks <= held_blocks + int'(valid && harness.held);
    end
  end

  // RANDOM TRAFFIC
  int unsigned valid_percent;
  int unsigned apply_percent;

  initial begin
    rst_n = 1'b0;
    soft_rst = 1'b0;
    early_valid = 1'b0;
    valid = 1'b0;
    apply = 1'b0;
    qam64 = 1'b0;
    mse = '0;
    cfg = '0;
    z_i = '0;
    z_q = '0;
    valid_percent = 90;
    apply_percent = 1;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      if (cycle % PHASE_CYCLES == 0) begin
        valid_percent = chance(50) ? 100 : 50 + $urandom % 50;
        apply_percent = chance(50) ? 0 : 1 + $urandom % 3;
      end

      rst_n = (cycle % 10000) != 9999;
      resets += int'(!rst_n);
      soft_rst = $urandom % 3000 == 0;
      early_valid = chance(valid_percent);
      valid = chance(valid_percent);
      apply = chance(apply_percent);
      if (apply) begin
        cfg.force_mode = chance(60) ? 2'($urandom % 4) : FORCE_AUTO;
        if (chance(20)) begin
          qam64 = !qam64;
        end
      end
      mse = 16'($urandom);
      cfg.mse_enter = 16'($urandom);
      cfg.mse_exit = 16'($urandom);
    end

    $display(
        "formal lms_mode testbench: %0d changes by MSE or K, %0d at a hold end, %0d by power, %0d returns to automatic, %0d held blocks, %0d resets",
        mse_k_changes, changes_at_hold_end, power_changes, returns, held_blocks, resets);
    if (mse_k_changes == 0 || changes_at_hold_end == 0 || power_changes == 0 || returns == 0) begin
      $error("formal lms_mode testbench: stimulus missed an event class");
    end
    $finish;
  end

endmodule
