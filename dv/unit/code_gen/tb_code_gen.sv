`include "csh_assert.svh"

module tb_code_gen;
  import csh_pkg::*;
  import csh_corr_lane_pkg::*;

  localparam int unsigned MAX_CODES = 32;
  localparam int unsigned CODE_CHIPS = 1 << CHIP_W;
  localparam int unsigned MAX_EVENTS = 64;
  localparam int unsigned MAX_CAPTURES = 8;
  localparam int unsigned MAX_CAPTURE_CHIPS = 256;
  localparam int unsigned RESET_CYCLES = 20;
  localparam int unsigned MAX_REPORTS = 30;

  typedef enum logic [1:0] {
    LaneIdle    = 2'd0,
    LanePreroll = 2'd1,
    LaneTrack   = 2'd2
  } lane_state_e;

  typedef enum int {
    EvStart,
    EvCommit,
    EvStop,
    EvReset,
    EvEnd,
    EvLoad,
    EvProbe,
    EvAlign
  } event_e;

  // one access of the code RAM window and what the RAM model decided for it
  typedef struct {
    logic              write;
    int                slot;
    int                word;
    logic [31:0]       data;
    logic [3:0]        strobe;
    logic              decided;
    logic              allowed;
    logic [31:0]       rdata;
  } ram_access_t;

  typedef struct {
    event_e           kind;
    int               round;
    int               slot;
    int               code;
    int               bank;
    int               chip;
    logic [NCO_W-1:0] frac;
    logic [NCO_W-1:0] freq;
  } plan_event_t;

  typedef struct {
    logic                valid;
    slot_t               slot;
    logic                check;
    tap_val_t [TAPS-1:0] taps;
    int                  capture;
    int                  capture_chip;
  } expect_t;

  typedef struct {
    int slot;
    int code;
    int chips;
  } capture_t;

  logic         clk;
  logic         rst_n;
  logic         wr_valid;
  codegen_wr_t  wr;
  logic         req_valid;
  codegen_req_t req;
  logic         rsp_valid;
  codegen_rsp_t rsp;
  logic         ram_rd;
  slot_t        ram_rd_slot;
  code_word_t   ram_rd_word;
  code_chips_t  ram_rd_data;
  slot_t        ram_cycle_slot;
  logic [SLOTS-1:0] slot_idle;
  reg_req_t     ram_req;
  reg_rsp_t     ram_rsp;

  csh_code_gen dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .wr_valid_i (wr_valid),
      .wr_i       (wr),
      .req_valid_i(req_valid),
      .req_i      (req),
      .rsp_valid_o(rsp_valid),
      .rsp_o      (rsp),
      .ram_rd_o   (ram_rd),
      .ram_slot_o (ram_rd_slot),
      .ram_word_o (ram_rd_word),
      .ram_rdata_i(ram_rd_data)
  );

  // the lane's code RAM, as lane 1 so that the window decode is not the trivial one
  localparam int unsigned RamLane = 1;

  csh_lane_code_ram #(
      .LaneIndex(RamLane)
  ) u_code_ram (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .cycle_slot_i(ram_cycle_slot),
      .slot_idle_i (slot_idle),
      .rd_en_i     (ram_rd),
      .rd_slot_i   (ram_rd_slot),
      .rd_word_i   (ram_rd_word),
      .rd_data_o   (ram_rd_data),
      .reg_req_i   (ram_req),
      .reg_rsp_o   (ram_rsp)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // codes and plan from the generator
  code_cfg_t                code_cfg           [             MAX_CODES];
  string                    code_name          [             MAX_CODES];
  logic        [       0:0] code_chips         [MAX_CODES * CODE_CHIPS];
  int                       num_codes;
  plan_event_t              plan               [            MAX_EVENTS];
  int                       num_events;
  capture_t                 captures           [          MAX_CAPTURES];
  string                    capture_name       [          MAX_CAPTURES];
  int                       num_captures;
  logic                     capture_bits       [          MAX_CAPTURES] [MAX_CAPTURE_CHIPS];
  logic                     capture_seen       [          MAX_CAPTURES] [MAX_CAPTURE_CHIPS];
  int                       end_round;

  // lane model, one entry per slot
  lane_state_e              lane_state         [                 SLOTS];
  logic                     ever_started       [                 SLOTS];
  logic                     active_bank        [                 SLOTS];
  int                       bank_code          [                 SLOTS] [                2];
  logic                     pending            [                 SLOTS];
  logic        [CHIP_W-1:0] chip_q             [                 SLOTS];
  logic        [ NCO_W-1:0] frac_q             [                 SLOTS];
  logic        [ NCO_W-1:0] freq_q             [                 SLOTS];
  int                       sec_index          [                 SLOTS];
  int                       period             [                 SLOTS];
  logic                     prev_valid         [                 SLOTS];
  logic                     prev_bank          [                 SLOTS];
  int                       prev_code          [                 SLOTS];
  int                       prev_sec           [                 SLOTS];
  logic                     align_pending      [                 SLOTS];
  int                       align_index        [                 SLOTS];

  // bank writes waiting for a cycle in which their slot is not in flight
  codegen_wr_t              wr_queue           [                     $];
  expect_t                  expect_queue       [                     $];

  int                       passed;
  int                       failed;
  int                       reports;
  int                       tracked_checks;
  int                       zero_checks;
  int                       starts_seen;
  int                       reseeds_seen;
  int                       start_commits_seen;
  int                       seg_wraps_seen;
  int                       aligns_seen;
  int                       aligns_moved;
  int                       aligns_dropped;
  longint                   cycle;

  function automatic int code_len(int code);
    return int'(code_cfg[code].len_m1) + 1;
  endfunction

  // code RAM model: chip 32k+i of a slot's page is bit i of word k, unknown until written
  logic [CODE_WORD_CHIPS-1:0] ram_model[SLOTS][CODE_WORDS];
  ram_access_t                ram_queue[$];
  ram_access_t                ram_current;
  int                         ram_stage;
  int                         ram_writes_taken;
  int                         ram_refused_state;
  int                         ram_refused_strobe;
  int                         ram_reads_checked;

  // a memory code reads its chips from the page of the slot that runs it
  function automatic logic chip_value(int s, int code, int chip, int sec);
    code_cfg_t cfg;
    logic      value;
    cfg = code_cfg[code];
    if (cfg.src == CodeMemory) begin
      value = ram_model[s][chip/CODE_WORD_CHIPS%CODE_WORDS][chip%CODE_WORD_CHIPS];
    end else begin
      value = code_chips[code*CODE_CHIPS+chip][0];
    end
    return value ^ (cfg.sec_en & cfg.sec_code[sec]);
  endfunction

  function automatic int sec_after(int code, int sec);
    return (sec + 1) % (int'(code_cfg[code].sec_len_m1) + 1);
  endfunction

  function automatic int clamp(int value);
    if (value > 256) return 256;
    if (value < -256) return -256;
    return value;
  endfunction

  // taps of the current sample of a tracking slot, from the interface specification
  function automatic tap_val_t [TAPS-1:0] expected_taps(int s, logic [TAP_FRAC_W-1:0] frac);
    tap_val_t [TAPS-1:0] taps;
    int                  code;
    int                  len;
    int                  chip;
    code = bank_code[s][active_bank[s]];
    len  = code_len(code);
    chip = int'(chip_q[s]);
    for (int k = 0; k < TAPS; k++) begin
      int   offset;
      int   x;
      int   step;
      logic known;
      logic value;
      offset = clamp(int'($signed(code_cfg[code].tap_off[k])));
      x = int'(frac) + offset;
      step = x < 0 ? -1 : (x >= 256 ? 1 : 0);
      known = 1'b1;
      value = 1'b0;
      if (step == 0) begin
        value = chip_value(s, code, chip, sec_index[s]);
      end else if (step < 0) begin
        if (chip > 0) begin
          value = chip_value(s, code, chip - 1, sec_index[s]);
        end else if (!prev_valid[s] || prev_bank[s] != active_bank[s]) begin
          known = 1'b0;
        end else begin
          value = chip_value(s, prev_code[s], code_len(prev_code[s]) - 1, prev_sec[s]);
        end
      end else begin
        if (chip < len - 1) begin
          value = chip_value(s, code, chip + 1, sec_index[s]);
        end else begin
          value = chip_value(s, code, 0, sec_after(code, sec_index[s]));
        end
      end
      taps[k].on  = known;
      taps[k].neg = known & (value ^ (code_cfg[code].boc & x[7]));
    end
    return taps;
  endfunction

  function automatic string show_taps(tap_val_t [TAPS-1:0] taps);
    string text;
    text = "";
    for (int k = 0; k < TAPS; k++) begin
      text = {text, taps[k].on ? (taps[k].neg ? "-" : "+") : "0"};
    end
    return text;
  endfunction

  task automatic check(logic ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (reports < MAX_REPORTS) begin
        $error("cycle %0d: %s", cycle, what);
      end
      reports++;
    end
  endtask

  // input files

  task automatic read_codes();
    int fd;
    int id;
    int count;
    code_cfg_t cfg;
    logic [31:0] field[26];
    logic [SEC_W-1:0] sec_code;
    fd = $fopen("codes.txt", "r");
    if (fd == 0) $fatal(1, "codes.txt is missing, the generator did not run");
    num_codes = 0;
    while (!$feof(
        fd
    )) begin
      count = $fscanf(
          fd,
          "%d %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h\n",
          id,
          field[1],
          field[2],
          field[3],
          field[4],
          field[5],
          field[6],
          field[7],
          field[8],
          field[9],
          field[10],
          field[11],
          field[12],
          field[13],
          field[14],
          field[15],
          field[16],
          field[17],
          sec_code,
          field[19],
          field[20],
          field[21],
          field[22],
          field[23],
          field[24],
          field[25]
      );
      if (count <= 0) break;
      if (count != 26 || id != num_codes || id >= MAX_CODES) begin
        $fatal(1, "codes.txt line %0d unreadable (%0d fields)", num_codes, count);
      end
      cfg = '0;
      cfg.src = field[25][0] ? CodeMemory : CodeLfsr;
      for (int r = 0; r < 2; r++) begin
        cfg.lfsr[r].galois = field[1+6*r][0];
        cfg.lfsr[r].len_m1 = field[2+6*r][LFSR_LEN_W-1:0];
        cfg.lfsr[r].taps = field[3+6*r][LFSR_W-1:0];
        cfg.lfsr[r].out_mask = field[4+6*r][LFSR_W-1:0];
        cfg.lfsr[r].init0 = field[5+6*r][LFSR_W-1:0];
        cfg.lfsr[r].init1 = field[6+6*r][LFSR_W-1:0];
      end
      cfg.len_m1 = field[13][CHIP_W-1:0];
      cfg.seg_en = field[14][0];
      cfg.seg_chip = field[15][CHIP_W-1:0];
      cfg.sec_en = field[16][0];
      cfg.sec_len_m1 = field[17][SEC_IDX_W-1:0];
      cfg.sec_code = sec_code;
      cfg.boc = field[19][0];
      for (int k = 0; k < TAPS; k++) begin
        cfg.tap_off[k] = field[20+k][TAP_OFF_W-1:0];
      end
      code_cfg[id] = cfg;
      $readmemb($sformatf("seq_%0d.mem", id), code_chips, id * CODE_CHIPS,
                id * CODE_CHIPS + code_len(id) - 1);
      num_codes++;
    end
    $fclose(fd);
    if (num_codes == 0) $fatal(1, "codes.txt holds no code");
  endtask

  task automatic read_plan();
    int    fd;
    int    count;
    string kind;
    string line;
    string name;
    int    a;
    int    b;
    int    c;
    int    d;
    int    e;
    logic [NCO_W-1:0] f;
    logic [NCO_W-1:0] g;
    fd = $fopen("plan.txt", "r");
    if (fd == 0) $fatal(1, "plan.txt is missing, the generator did not run");
    num_events = 0;
    num_captures = 0;
    end_round = -1;
    while ($fgets(
        line, fd
    )) begin
      count = $sscanf(line, "%s", kind);
      if (count <= 0) continue;
      if (num_events >= MAX_EVENTS) $fatal(1, "plan.txt has too many events");
      case (kind)
        "start": begin
          count = $sscanf(line, "%s %d %d %d %d %d %h %h", kind, a, b, c, d, e, f, g);
          if (count != 8) $fatal(1, "plan line unreadable: %s", line);
          plan[num_events] = '{EvStart, d, a, b, c, e, f, g};
          num_events++;
        end
        "commit": begin
          count = $sscanf(line, "%s %d %d %d", kind, a, b, c);
          if (count != 4) $fatal(1, "plan line unreadable: %s", line);
          plan[num_events] = '{EvCommit, c, a, b, 0, 0, '0, '0};
          num_events++;
        end
        "load": begin
          count = $sscanf(line, "%s %d %d %d", kind, a, b, c);
          if (count != 4) $fatal(1, "plan line unreadable: %s", line);
          plan[num_events] = '{EvLoad, c, a, b, 0, 0, '0, '0};
          num_events++;
        end
        "probe": begin
          count = $sscanf(line, "%s %d %d", kind, a, b);
          if (count != 3) $fatal(1, "plan line unreadable: %s", line);
          plan[num_events] = '{EvProbe, b, a, 0, 0, 0, '0, '0};
          num_events++;
        end
        "align": begin
          count = $sscanf(line, "%s %d %d %d", kind, a, b, c);
          if (count != 4) $fatal(1, "plan line unreadable: %s", line);
          plan[num_events] = '{EvAlign, b, a, c, 0, 0, '0, '0};
          num_events++;
        end
        "stop": begin
          count = $sscanf(line, "%s %d %d", kind, a, b);
          if (count != 3) $fatal(1, "plan line unreadable: %s", line);
          plan[num_events] = '{EvStop, b, a, 0, 0, 0, '0, '0};
          num_events++;
        end
        "reset", "end": begin
          count = $sscanf(line, "%s %d", kind, a);
          if (count != 2) $fatal(1, "plan line unreadable: %s", line);
          plan[num_events] = '{kind == "reset" ? EvReset : EvEnd, a, 0, 0, 0, 0, '0, '0};
          if (kind == "end") end_round = a;
          num_events++;
        end
        "capture": begin
          count = $sscanf(line, "%s %d %s %d %d", kind, a, name, b, c);
          if (count != 5 || num_captures >= MAX_CAPTURES || b > MAX_CAPTURE_CHIPS) begin
            $fatal(1, "plan line unreadable: %s", line);
          end
          captures[num_captures] = '{a, c, b};
          capture_name[num_captures] = name;
          num_captures++;
        end
        default: $fatal(1, "plan line unreadable: %s", line);
      endcase
    end
    $fclose(fd);
    if (end_round < 0) $fatal(1, "plan.txt has no end");
  endtask

  task automatic write_captures();
    for (int c = 0; c < num_captures; c++) begin
      int    fd;
      string bits;
      bits = "";
      for (int m = 0; m < captures[c].chips; m++) begin
        if (!capture_seen[c][m]) break;
        bits = {bits, capture_bits[c][m] ? "1" : "0"};
      end
      fd = $fopen($sformatf("capture_%s.txt", capture_name[c]), "w");
      $fdisplay(fd, "%s", bits);
      $fclose(fd);
      check(bits.len() == captures[c].chips, $sformatf(
            "capture %s holds %0d of %0d chips", capture_name[c], bits.len(), captures[c].chips));
    end
  endtask

  task automatic run_bm_check();
    int    fd;
    int    status;
    string command;
    fd = $fopen("bm_command", "r");
    if (fd == 0 || !$fgets(command, fd)) begin
      check(1'b0, "bm_command is missing");
      return;
    end
    $fclose(fd);
    status = $system({command.substr(0, command.len() - 2), " > bm_check.log 2>&1"});
    check(status == 0, $sformatf("minimal polynomial check exited %0d, see bm_check.log", status));
  endtask

  // lane operations

  task automatic reset_lane();
    for (int s = 0; s < SLOTS; s++) begin
      lane_state[s] = LaneIdle;
      ever_started[s] = 1'b0;
      active_bank[s] = 1'b0;
      bank_code[s][0] = -1;
      bank_code[s][1] = -1;
      pending[s] = 1'b0;
      prev_valid[s] = 1'b0;
      align_pending[s] = 1'b0;
      align_index[s] = 0;
    end
    wr_queue.delete();
    expect_queue.delete();
    ram_queue.delete();
    ram_stage = 0;
    ram_req = '0;
  endtask

  task automatic queue_bank(int s, int bank, int code);
    codegen_wr_t entry;
    entry.slot = slot_t'(s);
    entry.bank = bank[0];
    entry.cfg  = code_cfg[code];
    wr_queue.push_back(entry);
    bank_code[s][bank] = code;
  endtask

  // code RAM window accesses, one at a time, answered as the window rule decides

  task automatic queue_ram(logic write, int slot, int word, logic [31:0] data, logic [3:0] strobe);
    ram_access_t access;
    access = '{write, slot, word, data, strobe, 1'b0, 1'b0, '0};
    ram_queue.push_back(access);
  endtask

  task automatic queue_load(int slot, int code);
    for (int w = 0; w * CODE_WORD_CHIPS < code_len(code); w++) begin
      logic [31:0] data;
      for (int i = 0; i < CODE_WORD_CHIPS; i++) begin
        int chip;
        chip = w * CODE_WORD_CHIPS + i;
        data[i] = chip < code_len(code) ? code_chips[code*CODE_CHIPS+chip][0] : 1'b0;
      end
      queue_ram(1'b1, slot, w, data, 4'hF);
    end
  endtask

  // a write and a read of one word; a page in use is written with what it holds
  task automatic queue_probe(int slot);
    int          word;
    logic [31:0] data;
    word = $urandom_range(0, 1);
    data = $urandom();
    if (!$isunknown(ram_model[slot][word])) data = ram_model[slot][word];
    queue_ram(1'b1, slot, word, data, 4'hF);
    queue_ram(1'b0, slot, word, '0, 4'h0);
    // a write without every byte strobe is refused, since the RAM has no byte mask
    queue_ram(1'b1, slot, word, ~data, 4'b0011);
    queue_ram(1'b0, slot, word, '0, 4'h0);
  endtask

  // one cycle of the window: the answer of the last decision, then a new decision or request
  task automatic ram_step();
    int chan;
    if (ram_stage == 2) begin
      if (ram_rsp.ready !== 1'b1) begin
        check(1'b0, "code RAM access not answered in the cycle after its slot cycle");
      end else begin
        check(ram_rsp.err === !ram_current.allowed, $sformatf(
              "code RAM %s of slot %0d word %0d: err %b, expected %b",
              ram_current.write ? "write" : "read", ram_current.slot, ram_current.word,
              ram_rsp.err, !ram_current.allowed));
        if (!ram_current.write && ram_current.allowed) begin
          check(ram_rsp.rdata === ram_current.rdata, $sformatf(
                "code RAM read of slot %0d word %0d: %h, expected %h", ram_current.slot,
                ram_current.word, ram_rsp.rdata, ram_current.rdata));
          ram_reads_checked++;
        end
      end
      // the request stays up in the answer cycle, as the host interface holds it
      ram_stage = 3;
      return;
    end
    if (ram_rsp.ready !== 1'b0) check(1'b0, "code RAM answer without a request");
    if (ram_stage == 3) begin
      ram_req.valid = 1'b0;
      ram_stage = 0;
      return;
    end
    if (ram_stage == 1 && int'(ram_cycle_slot) == ram_current.slot) begin
      // the slot's own RAM cycle decides, on the slot's state in that cycle
      ram_current.allowed = slot_idle[ram_current.slot] &&
          (!ram_current.write || ram_current.strobe == 4'hF);
      if (!slot_idle[ram_current.slot]) ram_refused_state++;
      else if (!ram_current.allowed) ram_refused_strobe++;
      if (ram_current.allowed && ram_current.write) begin
        ram_model[ram_current.slot][ram_current.word] = ram_current.data;
        ram_writes_taken++;
      end
      if (ram_current.allowed && !ram_current.write) begin
        ram_current.rdata = ram_model[ram_current.slot][ram_current.word];
      end
      ram_stage = 2;
      return;
    end
    if (ram_stage == 0 && ram_queue.size() > 0) begin
      ram_current = ram_queue.pop_front();
      chan = RamLane * SLOTS + ram_current.slot;
      ram_req.valid = 1'b1;
      ram_req.write = ram_current.write;
      ram_req.addr = REG_ADDR_W'(WIN_CODE_RAM + CODE_RAM_PAGE_BYTES * chan + 4 * ram_current.word);
      ram_req.wdata = ram_current.data;
      ram_req.wstrb = ram_current.strobe;
      ram_stage = 1;
    end
  endtask

  task automatic apply_events(int round, int s, output logic do_reset, output logic do_end);
    do_reset = 1'b0;
    do_end   = 1'b0;
    for (int i = 0; i < num_events; i++) begin
      if (plan[i].round != round) continue;
      case (plan[i].kind)
        EvStart:
        if (plan[i].slot == s) begin
          queue_bank(s, plan[i].bank, plan[i].code);
          active_bank[s] = plan[i].bank[0];
          pending[s] = 1'b0;
          chip_q[s] = CHIP_W'(plan[i].chip);
          frac_q[s] = plan[i].frac;
          freq_q[s] = plan[i].freq;
          // pre-roll starts in the next round, after the bank write
          lane_state[s] = LanePreroll;
          ever_started[s] = 1'b1;
        end
        EvCommit:
        if (plan[i].slot == s) begin
          queue_bank(s, !active_bank[s], plan[i].code);
          pending[s] = 1'b1;
        end
        EvStop:
        if (plan[i].slot == s) begin
          lane_state[s] = LaneIdle;
          pending[s] = 1'b0;
        end
        EvAlign:
        if (plan[i].slot == s) begin
          align_pending[s] = 1'b1;
          align_index[s] = plan[i].code;
        end
        EvLoad: if (s == 0) queue_load(plan[i].slot, plan[i].code);
        EvProbe: if (s == 0) queue_probe(plan[i].slot);
        EvReset: if (s == 5) do_reset = 1'b1;
        EvEnd:   do_end = 1'b1;
        default: ;
      endcase
    end
  endtask

  // one sample of slot s: expected taps, code NCO advance and the request
  task automatic serve_slot(int s, logic started_this_round, output logic valid,
                            output codegen_req_t request, output expect_t entry);
    logic [   NCO_W:0] sum;
    logic              carry;
    logic              epoch;
    logic [CHIP_W-1:0] next_chip;
    int                code;
    request = '0;
    entry = '{1'b0, slot_t'(s), 1'b0, '0, -1, 0};
    valid = 1'b0;
    request.slot = slot_t'(s);
    request.frac = '0;

    if (lane_state[s] == LaneIdle || started_this_round) begin
      // a slot not started since reset must read zero taps
      if (!ever_started[s]) begin
        valid = 1'b1;
        entry.check = 1'b1;
        entry.taps = '0;
        zero_checks++;
      end
      entry.valid = valid;
      return;
    end

    code = bank_code[s][active_bank[s]];
    valid = 1'b1;
    entry.valid = 1'b1;
    request.frac = frac_q[s][NCO_W-1-:TAP_FRAC_W];
    if (lane_state[s] == LaneTrack) begin
      entry.check = 1'b1;
      entry.taps  = expected_taps(s, request.frac);
      tracked_checks++;
      for (int c = 0; c < num_captures; c++) begin
        if (captures[c].slot == s && captures[c].code == code && period[s] == 0 &&
            int'(chip_q[s]) < captures[c].chips &&
            !capture_seen[c][chip_q[s]]) begin
          capture_seen[c][chip_q[s]] = 1'b1;
          entry.capture = c;
          entry.capture_chip = int'(chip_q[s]);
        end
      end
    end

    sum = {1'b0, frac_q[s]} + {1'b0, freq_q[s]};
    carry = sum[NCO_W];
    frac_q[s] = sum[NCO_W-1:0];
    epoch = carry && int'(chip_q[s]) == code_len(code) - 1;
    next_chip = epoch ? '0 : chip_q[s] + CHIP_W'(carry);
    if (carry && code_cfg[code].seg_en && code_cfg[code].seg_chip == code_cfg[code].len_m1 &&
        next_chip == code_cfg[code].len_m1) begin
      seg_wraps_seen++;
    end

    request.advance = carry;
    request.epoch = epoch;
    request.chip = next_chip;
    request.start = epoch && lane_state[s] == LanePreroll;
    // a commit armed in pre-roll applies at the epoch that ends it, with both flags set
    request.reseed = epoch && pending[s];
    request.bank = request.reseed ? !active_bank[s] : active_bank[s];
    // an alignment goes out with the first epoch after it, where a seed takes precedence
    request.align = epoch && align_pending[s];
    request.sec_index = SEC_IDX_W'(align_index[s]);
    if (request.align) begin
      align_pending[s] = 1'b0;
      if (request.start || request.reseed) aligns_dropped++;
    end

    if (request.start) begin
      if (request.reseed) begin
        active_bank[s] = !active_bank[s];
        pending[s] = 1'b0;
        start_commits_seen++;
      end
      lane_state[s] = LaneTrack;
      prev_valid[s] = 1'b0;
      sec_index[s] = 0;
      period[s] = 0;
      starts_seen++;
    end else if (epoch && lane_state[s] == LaneTrack) begin
      prev_valid[s] = 1'b1;
      prev_bank[s]  = active_bank[s];
      prev_code[s]  = code;
      prev_sec[s]   = sec_index[s];
      if (request.reseed) begin
        active_bank[s] = !active_bank[s];
        pending[s] = 1'b0;
        sec_index[s] = 0;
        reseeds_seen++;
      end else if (request.align) begin
        // an index past the secondary code's length stands for 0
        int target;
        target = align_index[s] > int'(code_cfg[code].sec_len_m1) ? 0 : align_index[s];
        if (target != sec_after(code, sec_index[s])) aligns_moved++;
        $display("code_gen: slot %0d aligned to index %0d where it counted %0d", s, target,
                 sec_after(code, sec_index[s]));
        sec_index[s] = target;
        aligns_seen++;
      end else begin
        sec_index[s] = sec_after(code, sec_index[s]);
      end
      period[s]++;
    end
    chip_q[s] = next_chip;
  endtask

  task automatic compare(expect_t entry);
    if (rsp_valid !== entry.valid) begin
      check(1'b0, $sformatf("rsp_valid %b, expected %b", rsp_valid, entry.valid));
      return;
    end
    if (!entry.valid) begin
      passed++;
      return;
    end
    if (rsp.slot !== entry.slot) begin
      check(1'b0, $sformatf("rsp slot %0d, expected %0d", rsp.slot, entry.slot));
      return;
    end
    if (!entry.check) begin
      passed++;
      return;
    end
    if (rsp.taps !== entry.taps) begin
      check(1'b0, $sformatf(
            "slot %0d taps %s, expected %s (VE E P L VL)",
            entry.slot,
            show_taps(
                rsp.taps
            ),
            show_taps(
                entry.taps
            )
            ));
      return;
    end
    passed++;
    if (entry.capture >= 0) begin
      capture_bits[entry.capture][entry.capture_chip] = rsp.taps[TapP].neg;
    end
  endtask

  // main loop

  initial begin
    int                        round;
    int                        s;
    logic                      do_reset;
    logic                      do_end;
    logic                      started        [SLOTS];
    logic                      valid;
    codegen_req_t              request;
    expect_t                   entry;
    logic         [SLOT_W-1:0] last_slot;
    longint                    watchdog_limit;

    passed = 0;
    failed = 0;
    reports = 0;
    tracked_checks = 0;
    zero_checks = 0;
    starts_seen = 0;
    reseeds_seen = 0;
    start_commits_seen = 0;
    seg_wraps_seen = 0;
    aligns_seen = 0;
    aligns_moved = 0;
    aligns_dropped = 0;
    ram_writes_taken = 0;
    ram_refused_state = 0;
    ram_refused_strobe = 0;
    ram_reads_checked = 0;
    cycle = 0;
    read_codes();
    read_plan();
    for (int c = 0; c < MAX_CAPTURES; c++) begin
      for (int m = 0; m < MAX_CAPTURE_CHIPS; m++) begin
        capture_seen[c][m] = 1'b0;
        capture_bits[c][m] = 1'b0;
      end
    end
    watchdog_limit = longint'(end_round + 10) * SLOTS + 4 * RESET_CYCLES;
    reset_lane();

    rst_n = 1'b0;
    wr_valid = 1'b0;
    wr = '0;
    req_valid = 1'b0;
    req = '0;
    ram_cycle_slot = slot_t'(SLOTS - 1);
    slot_idle = '1;
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;

    round = 0;
    s = 0;
    last_slot = '0;
    do_end = 1'b0;
    while (!do_end) begin
      cycle++;
      if (cycle > watchdog_limit) $fatal(1, "watchdog: %0d cycles without reaching the end", cycle);

      // response of the request three cycles back
      if (expect_queue.size() == CODEGEN_LAT) begin
        compare(expect_queue.pop_front());
      end else if (rsp_valid !== 1'b0) begin
        check(1'b0, "response without a request");
      end

      if (s == 0) begin
        for (int k = 0; k < SLOTS; k++) started[k] = 1'b0;
      end
      apply_events(round, s, do_reset, do_end);
      if (do_end) break;
      if (do_reset) begin
        // reset in the middle of a round, then the round count goes on from slot 0
        req_valid = 1'b0;
        wr_valid = 1'b0;
        rst_n = 1'b0;
        reset_lane();
        repeat (RESET_CYCLES) begin
          @(negedge clk);
          if (rsp_valid !== 1'b0) check(1'b0, "response during reset");
        end
        rst_n = 1'b1;
        round++;
        s = 0;
        for (int k = 0; k < SLOTS; k++) started[k] = 1'b0;
        apply_events(round, s, do_reset, do_end);
      end
      // a start only queues its bank write in its own round
      for (int i = 0; i < num_events; i++) begin
        if (plan[i].kind == EvStart && plan[i].round == round && plan[i].slot == s) begin
          started[s] = 1'b1;
        end
      end

      serve_slot(s, started[s], valid, request, entry);
      req_valid = valid;
      req = request;
      expect_queue.push_back(entry);

      // bank write, away from the request of this cycle and the one in the state stage
      wr_valid = 1'b0;
      if (wr_queue.size() > 0 && wr_queue[0].slot != slot_t'(s) && wr_queue[0].slot != last_slot) begin
        wr = wr_queue.pop_front();
        wr_valid = 1'b1;
      end
      last_slot = slot_t'(s);

      // the generator's stage 1, and so the RAM, holds the slot of the last cycle
      ram_cycle_slot = s == 0 ? slot_t'(SLOTS - 1) : slot_t'(s - 1);
      for (int k = 0; k < SLOTS; k++) slot_idle[k] = lane_state[k] == LaneIdle;
      ram_step();

      @(negedge clk);
      if (s == SLOTS - 1) begin
        s = 0;
        round++;
      end else begin
        s++;
      end
    end

    // drain, with no request in the last cycle
    req_valid = 1'b0;
    wr_valid  = 1'b0;
    expect_queue.push_back('{1'b0, '0, 1'b0, '0, -1, 0});
    while (expect_queue.size() > 0) begin
      @(negedge clk);
      cycle++;
      compare(expect_queue.pop_front());
    end

    write_captures();
    run_bm_check();

    // the plan exercised what it was written for
    check(starts_seen == SLOTS + 9, $sformatf("%0d starts, expected %0d", starts_seen, SLOTS + 9));
    check(reseeds_seen == 6, $sformatf("%0d re-seeds, expected 6", reseeds_seen));
    check(ram_queue.size() == 0 && ram_stage == 0, "code RAM accesses left over");
    check(ram_writes_taken == 128 + 160 + 256 + 64 + 2 + 1, $sformatf(
          "%0d code RAM writes taken", ram_writes_taken));
    check(ram_refused_state == 4 * 4, $sformatf(
          "%0d code RAM accesses refused for a running slot", ram_refused_state));
    check(ram_refused_strobe == 1, $sformatf(
          "%0d code RAM writes refused for their strobes", ram_refused_strobe));
    check(ram_reads_checked == 2, $sformatf("%0d code RAM reads checked", ram_reads_checked));
    check(start_commits_seen == 1, $sformatf(
          "%0d commits at the end of pre-roll, expected 1", start_commits_seen));
    check(seg_wraps_seen >= 8, $sformatf("segment switch at the wrap seen %0d times", seg_wraps_seen
          ));
    check(aligns_seen == 7 && aligns_moved == 7, $sformatf(
          "%0d alignments applied, %0d of them moving the index, expected 7 and 7", aligns_seen,
          aligns_moved));
    check(aligns_dropped == 2, $sformatf("%0d alignments met a seed, expected 2", aligns_dropped));
    check(zero_checks >= 2 * SLOTS, $sformatf("only %0d samples of unstarted slots", zero_checks));
    check(tracked_checks > 500000, $sformatf("only %0d tracked samples checked", tracked_checks));

    $display("code_gen: %0d tracked samples, %0d unstarted samples, %0d starts, %0d re-seeds",
             tracked_checks, zero_checks, starts_seen, reseeds_seen);
    $display("code_gen: %0d alignments applied, %0d at a seed", aligns_seen, aligns_dropped);
    $display("code_gen: code RAM %0d writes taken, %0d refused while running, %0d for strobes",
             ram_writes_taken, ram_refused_state, ram_refused_strobe);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "code_gen test failed");
    end
  end

endmodule
