`timescale 1ns / 1ps

module tb_mitigation_loss;
  import csh_pkg::*;
  import csh_band_if_pkg::*;

  // four units: blank mode without and with pulses, hybrid mode without and with pulses
  localparam int unsigned Units = 4;
  localparam int unsigned Latency = 34;
  localparam int unsigned Settle = 4000;
  localparam longint Watchdog = 20_000_000;
  localparam real BlankLimitDb = 1.0;
  localparam real HybridLimitDb = 1.5;
  localparam logic [19:0] Base = 20'h03000;

  logic        clk;
  logic        rst_n;
  round_t      round;
  reg_req_t    req[Units];
  reg_rsp_t    rsp[Units];
  sample8_t    sample[Units];
  sample3_t    out[Units];
  agc_sample_t agc_sample[Units];
  logic        seed_valid[Units];
  logic [15:0] seed[Units];
  agc_cfg_t    agc_cfg;

  for (genvar u = 0; u < Units; u++) begin : g_unit
    csh_mitigation dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .round_i      (round),
      .reg_req_i    (req[u]),
      .reg_rsp_o    (rsp[u]),
      .sample_i     (sample[u]),
      .requant_i    (24'h0E_09_05),
      .seed_valid_i (seed_valid[u]),
      .seed_i       (seed[u]),
      .agc_o        (agc_sample[u]),
      .sample_o     (out[u])
    );

    csh_band_agc u_agc (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .slot_i        (round.slot),
      .sample_i      (agc_sample[u]),
      .cfg_i         (agc_cfg),
      .restart_i     (1'b0),
      .word_wr_i     (1'b0),
      .word_wdata_i  ('0),
      .word_o        (),
      .word_changed_o(),
      .acc_o         (),
      .seed_valid_o  (seed_valid[u]),
      .seed_o        (seed[u]),
      .lockout_o     ()
    );
  end

  initial clk = 1'b0;
  always #0.873 clk = ~clk;

  longint cycle;
  always @(posedge clk) begin
    cycle++;
    if (cycle > Watchdog) $fatal(1, "watchdog: no end after %0d cycles", cycle);
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      round.index      <= '0;
      round.slot       <= '0;
      round.start      <= 1'b1;
      round.meas_epoch <= 1'b0;
    end else begin
      round.slot  <= round.slot == 13 ? '0 : round.slot + 1;
      round.start <= round.slot == 13;
      if (round.slot == 13) round.index <= round.index + 1;
    end
  end

  task automatic write_reg(int unsigned u, logic [19:0] addr, logic [31:0] data);
    @(negedge clk);
    req[u] = '{valid: 1'b1, write: 1'b1, addr: addr, wdata: data, wstrb: 4'hF};
    do @(posedge clk); while (!rsp[u].ready);
    if (rsp[u].err) $error("unit %0d: write %05h refused", u, addr);
    @(negedge clk);
    req[u] = '0;
  endtask

  // samples and replica
  logic [7:0] clean_i[$];
  logic [7:0] clean_q[$];
  logic [7:0] pulsed_i[$];
  logic [7:0] pulsed_q[$];
  int         ref_i[$];
  int         ref_q[$];
  logic [15:0] notch_k[3];
  logic [15:0] notch_g[3];

  task automatic load_files();
    int fd;
    int a;
    int b;
    int c;
    int d;
    int e;
    int f;
    fd = $fopen("loss.txt", "r");
    if (fd == 0) $fatal(1, "loss.txt missing");
    while ($fscanf(fd, "%h %h %h %h %d %d", a, b, c, d, e, f) == 6) begin
      clean_i.push_back(8'(a));
      clean_q.push_back(8'(b));
      pulsed_i.push_back(8'(c));
      pulsed_q.push_back(8'(d));
      ref_i.push_back(e);
      ref_q.push_back(f);
    end
    $fclose(fd);
    fd = $fopen("notches.txt", "r");
    if (fd == 0) $fatal(1, "notches.txt missing");
    for (int j = 0; j < 3; j++) begin
      if ($fscanf(fd, "%h %h", a, b) != 2) $fatal(1, "notches.txt short");
      notch_k[j] = 16'(a);
      notch_g[j] = 16'(b);
    end
    $fclose(fd);
    if (clean_i.size() < 2 * Settle) $fatal(1, "loss.txt short");
  endtask

  function automatic int level(logic [2:0] code);
    return (code[2] ? -1 : 1) * (2 * int'(code[1:0]) + 1);
  endfunction

  // correlation with the replica and its sum of squares, per unit
  real corr[Units];
  real power[Units];
  int  blanked[Units];

  function automatic real snr(int unsigned u);
    return corr[u] * corr[u] / power[u] - 1.0;
  endfunction

  initial begin
    int unsigned total;
    real loss_blank;
    real loss_hybrid;
    cycle = 0;
    for (int u = 0; u < Units; u++) begin
      req[u] = '0;
      sample[u] = '0;
      corr[u] = 0.0;
      power[u] = 0.0;
      blanked[u] = 0;
    end
    agc_cfg = '{loop: 1'b0, window_log2: 4'd12, target: 9'd13, gain: 8'd16, lock_limit: 16'd2048};
    rst_n = 1'b0;
    load_files();
    total = clean_i.size();
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // detection at 4 times the floor, guards of 16 samples, swap at once into the mode
    for (int u = 0; u < Units; u++) begin
      write_reg(u, Base + 20'h10, 32'h08_7F_40);
      write_reg(u, Base + 20'h14, 32'h10_10);
      if (u < 2) begin
        write_reg(u, Base + 20'h40, 32'h0_0_0_0_1);
      end else begin
        write_reg(u, Base + 20'h40, 32'hF_7_7_2_3);
        for (int j = 0; j < 3; j++) begin
          write_reg(u, Base + 20'h44 + 20'(8 * j), 32'(notch_k[j]));
          write_reg(u, Base + 20'h48 + 20'(8 * j), 32'(notch_g[j]));
        end
      end
      write_reg(u, Base + 20'h04, 32'h1);
    end

    for (int unsigned n = 0; n < total + Latency; n++) begin
      while (round.slot != 0) @(negedge clk);
      if (n >= Latency + Settle) begin
        int unsigned k;
        k = n - Latency;
        for (int u = 0; u < Units; u++) begin
          if (out[u].valid && !out[u].blanked) begin
            real c;
            c = real'(level(out[u].i) * ref_i[k] + level(out[u].q) * ref_q[k]);
            corr[u] += c;
            power[u] += c * c;
          end
          blanked[u] += int'(out[u].blanked);
        end
      end
      @(posedge clk);
      for (int u = 0; u < Units; u++) begin
        if (n < total) begin
          sample[u] <= '{valid: 1'b1, iq: (u % 2 == 0) ? '{i: clean_i[n], q: clean_q[n]}
                                                       : '{i: pulsed_i[n], q: pulsed_q[n]}};
        end else begin
          sample[u] <= '0;
        end
      end
      @(negedge clk);
    end

    for (int u = 0; u < Units; u++) begin
      $display("unit %0d: correlation %.6e, sum of squares %.6e, SNR %.6e", u, corr[u], power[u],
               snr(u));
    end
    loss_blank = 10.0 * $log10(snr(0) / snr(1));
    loss_hybrid = 10.0 * $log10(snr(2) / snr(3));
    $display("post-correlation SNR without pulses: blank %.2f dB, hybrid %.2f dB",
             10.0 * $log10(snr(0)), 10.0 * $log10(snr(2)));
    $display("blanked samples: blank %0d and %0d, hybrid %0d and %0d of %0d", blanked[0],
             blanked[1], blanked[2], blanked[3], total - Settle);
    $display("mitigation loss: blank mode %.3f dB (limit %.1f), hybrid mode %.3f dB (limit %.1f)",
             loss_blank, BlankLimitDb, loss_hybrid, HybridLimitDb);
    if (!(loss_blank < BlankLimitDb)) $error("blank mode loss %.3f dB", loss_blank);
    if (!(loss_hybrid < HybridLimitDb)) $error("hybrid mode loss %.3f dB", loss_hybrid);
    if (loss_blank < BlankLimitDb && loss_hybrid < HybridLimitDb) $display("TEST PASSED");
    $finish;
  end

endmodule
