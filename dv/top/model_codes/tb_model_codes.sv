module tb_model_codes;
  import csh_pkg::*;
  import csh_model_pkg::*;

  int errors;
  int compared;

  function automatic code_cfg_t read_code(int fd, output int id);
    code_cfg_t cfg;
    int len_m1;
    int seg_en;
    int seg_chip;
    int fields[12];
    cfg = '0;
    if ($fscanf(fd, "%h %h %h %h", id, len_m1, seg_en, seg_chip) != 4) begin
      id = -1;
      return cfg;
    end
    for (int k = 0; k < 12; k++) void'($fscanf(fd, "%h", fields[k]));
    cfg.src = CodeLfsr;
    cfg.len_m1 = CHIP_W'(len_m1);
    cfg.seg_en = seg_en[0];
    cfg.seg_chip = CHIP_W'(seg_chip);
    for (int r = 0; r < 2; r++) begin
      cfg.lfsr[r].galois = fields[6*r][0];
      cfg.lfsr[r].len_m1 = LFSR_LEN_W'(fields[6*r+1]);
      cfg.lfsr[r].taps = LFSR_W'(fields[6*r+2]);
      cfg.lfsr[r].out_mask = LFSR_W'(fields[6*r+3]);
      cfg.lfsr[r].init0 = LFSR_W'(fields[6*r+4]);
      cfg.lfsr[r].init1 = LFSR_W'(fields[6*r+5]);
    end
    return cfg;
  endfunction

  initial begin
    int fd;
    int id;
    code_cfg_t cfg;
    csh_code_seq seq;
    csh_lock_cfg lock_cfg;
    int codes;

    fd = $fopen("codes.txt", "r");
    if (fd == 0) $fatal(1, "codes.txt is missing");
    codes = 0;
    forever begin
      string chips;
      int chip_fd;
      int mismatches;
      cfg = read_code(fd, id);
      if (id < 0) break;
      seq = new(cfg);
      chip_fd = $fopen($sformatf("chips_%0d.txt", id), "r");
      if (chip_fd == 0) $fatal(1, "chips_%0d.txt is missing", id);
      void'($fscanf(chip_fd, "%s", chips));
      $fclose(chip_fd);
      if (chips.len() != seq.length) begin
        $error("code %0d: model length %0d, reference %0d", id, seq.length, chips.len());
        errors++;
        continue;
      end
      mismatches = 0;
      for (int k = 0; k < seq.length; k++) begin
        if (seq.chips[k] != (chips[k] == "1")) mismatches++;
      end
      compared += seq.length;
      if (mismatches != 0) begin
        $error("code %0d: %0d of %0d chips differ from the reference sequence", id, mismatches,
               seq.length);
        errors++;
      end
      codes++;
    end
    $fclose(fd);
    if (codes < 7) begin
      $error("only %0d codes were read", codes);
      errors++;
    end

    // table end points stated by the lock and C/N0 chapter
    lock_cfg = new();
    if (lock_cfg.table_lookup[0] != 184 || lock_cfg.table_lookup[255] != 65444) begin
      $error("logarithm table ends %0d and %0d", lock_cfg.table_lookup[0],
             lock_cfg.table_lookup[255]);
      errors++;
    end

    // loop engine tables against the formulas of the loop engine chapter
    for (int i = 0; i < 16; i++) begin
      int expect_angle;
      expect_angle = int'($floor(1048576.0 * $atan(2.0 ** (-i)) / (2.0 * 3.14159265358979) + 0.5));
      if (csh_loop_math::angle_table[i] != expect_angle) begin
        $error("angle a[%0d] = %0d, formula gives %0d", i, csh_loop_math::angle_table[i],
               expect_angle);
        errors++;
      end
    end
    if (csh_loop_math::recip_seed(0) != 65028 || csh_loop_math::recip_seed(63) != 32897 ||
        csh_loop_math::recip_seed(27) != 45839) begin
      $error("reciprocal seeds differ from the table");
      errors++;
    end
    begin
      longint angle;
      longint magnitude;
      csh_loop_math::cordic(0, 0, 1'b1, angle, magnitude);
      if (angle != 290924 || magnitude != 0) begin
        $error("cordic of zero gives %0d, %0d", angle, magnitude);
        errors++;
      end
      // 45 degrees: angle 2^17 in units of 2^-20 cycle, within the CORDIC resolution
      csh_loop_math::cordic(30000, 30000, 1'b1, angle, magnitude);
      if (angle < 131072 - 12 || angle > 131072 + 12) begin
        $error("cordic of (30000, 30000) gives angle %0d", angle);
        errors++;
      end
      csh_loop_math::cordic(-30000, 0, 1'b1, angle, magnitude);
      if (angle > -524276 && angle < 524276) begin
        $error("cordic of (-30000, 0) gives angle %0d", angle);
        errors++;
      end
    end

    $display("%0d codes, %0d chips compared", codes, compared);
    $display("%0d passed, %0d failed", (errors == 0) ? 1 : 0, errors);
    if (errors == 0 && compared > 0) $display("TEST PASSED");
    $finish;
  end

  initial begin
    #1ms;
    $fatal(1, "watchdog");
  end
endmodule
