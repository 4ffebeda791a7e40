// Self-checking unit testbench of the FFE against a direct sum of products.

module pf_ffe_tb;
  import pf_pkg::*;

  localparam int Blocks = 400;
  localparam int Ring = 8;
  localparam int WatchdogCycles = Blocks + 200;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // DUT
  pf_desc_t   desc_in;
  ext_block_t ext;
  taps_t      taps;
  pf_desc_t   desc_out;
  sym_block_t y;

  pf_ffe u_dut (
      .clk_i (clk),
      .rst_ni(rst_n),
      .desc_i(desc_in),
      .ext_i (ext),
      .taps_i(taps),
      .desc_o(desc_out),
      .y_o   (y)
  );

  // RANDOM NUMBERS
  logic [31:0] rng_state = 32'h0bad_5eed;

  function automatic logic [31:0] rand32();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 17);
    rng_state = rng_state ^ (rng_state << 5);
    return rng_state;
  endfunction

  // REFERENCE
  function automatic logic signed [SYM_W-1:0] round_sat(input longint acc);
    longint rounded;
    rounded = (acc + 128) >>> 8;
    if (rounded > 2047) return 12'sd2047;
    if (rounded < -2048) return -12'sd2048;
    return SYM_W'(rounded);
  endfunction

  function automatic sym_block_t reference(input ext_block_t x, input taps_t h);
    sym_block_t result;
    longint acc_re;
    longint acc_im;
    int s;
    for (int o = 0; o < POLS; o++) begin
      for (int k = 0; k < P; k++) begin
        acc_re = 0;
        acc_im = 0;
        for (int i = 0; i < POLS; i++) begin
          for (int t = 0; t < TAPS; t++) begin
            s = 2 * k + t + ((TAPS - 1) / 2) % 2;
            acc_re += longint'(h[o][i][t].re) * longint'(x[i][s].re)
                - longint'(h[o][i][t].im) * longint'(x[i][s].im);
            acc_im += longint'(h[o][i][t].re) * longint'(x[i][s].im)
                + longint'(h[o][i][t].im) * longint'(x[i][s].re);
          end
        end
        result[o][k].re = round_sat(acc_re);
        result[o][k].im = round_sat(acc_im);
      end
    end
    return result;
  endfunction

  // Mostly random data, with runs at the extremes to reach saturation
  task automatic make_inputs(input int kind);
    for (int i = 0; i < POLS; i++) begin
      for (int s = 0; s < SAMPLES + TAPS - 1; s++) begin
        ext[i][s] = csample_t'(rand32());
        if (kind == 1) ext[i][s] = '{re: -8'sd128, im: 8'sd127};
      end
    end
    for (int o = 0; o < POLS; o++) begin
      for (int i = 0; i < POLS; i++) begin
        for (int t = 0; t < TAPS; t++) begin
          taps[o][i][t] = mtap_t'(rand32());
          if (kind == 1) taps[o][i][t] = '{re: -12'sd2048, im: 12'sd2047};
          if (kind == 2) taps[o][i][t] = mtap_t'(rand32() % 32'd256);
        end
      end
    end
  endtask

  sym_block_t expect_y    [Ring];
  bit         expect_valid[Ring];
  int         checks;
  int         saturated;

  initial begin
    desc_in = '0;
    ext     = '0;
    taps    = '0;
    for (int r = 0; r < Ring; r++) expect_valid[r] = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int cyc = 0; cyc < Blocks + LAT_FFE + 2; cyc++) begin
      @(negedge clk);
      if (cyc >= LAT_FFE) begin
        if (desc_out.valid !== expect_valid[(cyc-LAT_FFE)%Ring]) begin
          $fatal(1, "cycle %0d: valid out of step", cyc);
        end
        if (desc_out.valid) begin
          if (desc_out.seq !== 16'(cyc - LAT_FFE)) $fatal(1, "cycle %0d: descriptor differs", cyc);
          if (y !== expect_y[(cyc-LAT_FFE)%Ring]) begin
            for (int o = 0; o < POLS; o++) begin
              for (int k = 0; k < P; k++) begin
                if (y[o][k] !== expect_y[(cyc-LAT_FFE)%Ring][o][k]) begin
                  $display("  y[%0d][%0d] = (%0d, %0d), expected (%0d, %0d)", o, k, y[o][k].re,
                           y[o][k].im, expect_y[(cyc-LAT_FFE)%Ring][o][k].re,
                           expect_y[(cyc-LAT_FFE)%Ring][o][k].im);
                end
              end
            end
            $fatal(1, "cycle %0d: FFE output differs", cyc);
          end
          checks++;
        end
      end

      desc_in = '0;
      expect_valid[cyc%Ring] = 1'b0;
      if (cyc < Blocks && (rand32() % 8) != 0) begin
        make_inputs((cyc % 50 == 7) ? 1 : (cyc % 5 == 0) ? 2 : 0);
        desc_in.valid = 1'b1;
        desc_in.seq = 16'(cyc);
        desc_in.ctx = CTX_W'(rand32());
        expect_y[cyc%Ring] = reference(ext, taps);
        expect_valid[cyc%Ring] = 1'b1;
        for (int o = 0; o < POLS; o++) begin
          for (int k = 0; k < P; k++) begin
            if (expect_y[cyc%Ring][o][k].im == -12'sd2048) saturated++;
          end
        end
      end else begin
        make_inputs(0);
      end
    end
    if (saturated == 0) $fatal(1, "no saturated output");
    $display("PASS");
    $display("ffe: %0d checks passed", checks);
    $finish;
  end

  // WATCHDOG
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog: FFE bench ran past %0d cycles", WatchdogCycles);
  end

endmodule
