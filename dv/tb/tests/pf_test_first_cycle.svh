// FIRST CYCLE AFTER RESET
// The reset is released at several offsets from the clock edge, once after a pulse that sees no
// edge, and the APB access has either its setup or its access phase in the first cycle with
// TREADY high. Drives change 2 time units after the edge, after the channel thread clears TVALID.
longint release_cycles = -1;

task automatic next_edge();
  @(posedge clk_i);
  #2;
endtask

task automatic first_cycle_pass(int variant);
  logic [31:0] value;
  int release_offset[4] = '{5, 1, 8, 5};  // after the edge, or after the pulse start for variant 2
  bit traffic = variant != 1;
  bit read_id = variant == 2;
  int waited = 0;
  longint released;

  if (traffic) begin
    commit(0, random_cfg(2));
    channel_start(0, 8, 1 << 20, SOURCE_RANDOM);
    wait_cycles(300 + 3 * variant);
  end

  // RESET
  @(posedge clk_i);
  #1;
  rst_ni = 1'b0;
  history_reset();
  scoreboard_reset();
  if (variant != 2) begin
    wait_cycles(6);
    @(posedge clk_i);
  end
  repeat (release_offset[variant]) #1;
  rst_ni = 1'b1;
  released = cycle;

  if (variant == 3) begin
    // ACCESS PHASE IN THE FIRST CYCLE
    // The setup phase goes out in the last cycle of the synchronizer, measured by variant 0.
    if (release_cycles < 1) $fatal(1, "pf_tb: %s synchronizer depth not measured", test_name);
    while (cycle - released < release_cycles - 1) next_edge();
    if (s_axis_tready_o) $fatal(1, "pf_tb: %s reset released earlier than on the measured pass", test_name);
    psel_i = 1'b1;
    penable_i = 1'b0;
    pwrite_i = 1'b1;
    paddr_i = REG_GLOBAL_IRQ_MASK;
    pwdata_i = 32'h1;
    pstrb_i = 4'hF;
    next_edge();
    if (!s_axis_tready_o) $fatal(1, "pf_tb: %s reset released later than on the measured pass", test_name);
    penable_i = 1'b1;
  end else begin
    // SETUP PHASE IN THE FIRST CYCLE
    while (!s_axis_tready_o) begin
      next_edge();
      if (++waited > 64) $fatal(1, "pf_tb: %s TREADY low 64 cycles after reset", test_name);
    end
    if (variant == 0) release_cycles = cycle - released;
    psel_i = 1'b1;
    penable_i = 1'b0;
    pwrite_i = !read_id;
    paddr_i = read_id ? REG_ID : REG_GLOBAL_IRQ_MASK;
    pwdata_i = 32'h1;
    pstrb_i = 4'hF;
  end
  s_axis_tvalid_i = 1'b1;
  s_axis_tdest_i = '0;
  s_axis_tdata_i = '0;
  if (variant != 3) begin
    next_edge();
    penable_i = 1'b1;
  end
  @(negedge clk_i);
  if (!pready_o || pslverr_o)
    $fatal(1, "pf_tb: %s variant %0d APB access not taken (PREADY %0d, PSLVERR %0d)", test_name, variant,
           pready_o, pslverr_o);
  if (read_id && prdata_o != ID_VALUE)
    $fatal(1, "pf_tb: %s ID read 0x%08h right after reset", test_name, prdata_o);
  next_edge();
  psel_i = 1'b0;
  penable_i = 1'b0;
  pwrite_i = 1'b0;

  // The beat went to a context without groups, so it shows as one drop
  apb_read(ctx_addr(0, OFS_CNT_DROP), value);
  if (value[15:0] != 16'd1)
    $fatal(1, "pf_tb: %s variant %0d CNT_DROP %0d after the first beat, expected 1", test_name, variant,
           value[15:0]);
  if (!read_id) begin
    apb_read(REG_GLOBAL_IRQ_MASK, value);
    if (value != 32'h1)
      $fatal(1, "pf_tb: %s variant %0d GLOBAL_IRQ_MASK 0x%08h after the write right after reset, expected 1",
             test_name, variant, value);
    apb_write(REG_GLOBAL_IRQ_MASK, 32'h0);
  end
  $display("pf_tb: %s variant %0d passed, TREADY %0d cycles after the release", test_name, variant,
           release_cycles);

  commit(0, random_cfg(2));
  channel_start(0, 8, 100, SOURCE_RANDOM);
  drain_and_account();
endtask

task automatic test_first_cycle();
  for (int variant = 0; variant < 4; variant++) first_cycle_pass(variant);
endtask

`PF_TB_TEST("first_cycle_after_reset", 40000, test_first_cycle())
