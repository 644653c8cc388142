`include "fsl_defs.vh"

class dec_case;
  string dir;
  string name;
  string error;

  int mode = -1;
  int n_log = -1;
  int a = -1;
  int k = -1;
  int e = -1;
  int crc_len = -1;
  int list_size = -1;
  int rnti_count = -1;
  logic [`FSL_RNTI_COUNT*`FSL_RNTI_W-1:0] rnti = '0;
  int t_core = -1;
  int t_out = -1;
  int schedule_length = -1;

  int exp_status = -1;
  int exp_metric = -1;
  int exp_rnti_index = -1;
  int done_offset = -1;
  bit have_payload;
  logic [`FSL_A_MAX-1:0] exp_payload = '0;

  logic [`FSL_LLR_W-1:0] llr[$];
  logic [`FSL_INSTR_W-1:0] sched[$];
  logic [`FSL_LMAP_W-1:0] lmap[$];
endclass

class dec_job;
  dec_case c;
  string label;
  bit failed;
  bit reported;
  string reason;
  int messages;
  int load_cyc = -1;
  int dec_cyc = -1;
  int exp_cyc = -1;
  int cons_start_cyc = -1;

  function new(dec_case c, string label);
    this.c = c;
    this.label = label;
  endfunction
endclass

module tb_dec;

  parameter int DEC_N_MAX = 512;
  parameter int LIST_SIZE = 8;
  parameter int DEC_UPLINK = 0;

  localparam int BEAT_LLRS = `FSL_CH_BEAT_LLRS;
  localparam int LM_LEAVES = 8;
  localparam int CH_DATA_W = BEAT_LLRS * `FSL_LLR_W;
  localparam int LM_DATA_W = LM_LEAVES * `FSL_LMAP_W;
  localparam int ADDR_W = 16;
  localparam int LOAD_WATCHDOG = 200000;
  localparam int LATE_WINDOW = 4000;
  localparam int MAX_MESSAGES = 8;
  localparam int T_CRC_FIXED = 26;

  // bench state
  logic clk = 1'b0;
  logic rst = 1'b1;
  int cyc = 0;
  bit powerup = 1'b1;

  int max_gap = 24;
  int bypass_construct = 0;
  int reset_test = 1;
  int verbose = 0;
  int seed = 1;
  int passed = 0;
  int failed = 0;
  int stray_count = 0;
  int stray_reported = 0;

  dec_case cases[$];
  dec_job pending[$];

  // construct monitor state, queued because a construction may start on the
  // done cycle of the one before
  dec_job cons_runs[$];
  int cons_idle_writes;
  logic [`FSL_INSTR_W-1:0] cons_sch_seen[int];
  logic [LM_DATA_W-1:0] cons_lm_seen[int];

  // engine ports
  logic load_start = 1'b0;
  logic [`FSL_MODE_W-1:0] load_mode = '0;
  logic [`FSL_N_LOG_W-1:0] load_n_log = '0;
  logic [`FSL_A_W-1:0] load_a = '0;
  logic [`FSL_K_W-1:0] load_k = '0;
  logic [4:0] load_crc_len = '0;
  logic [`FSL_RNTI_COUNT*`FSL_RNTI_W-1:0] load_rnti = '0;
  logic [2:0] load_rnti_count = '0;
  logic ch_wr_en = 1'b0;
  logic [ADDR_W-1:0] ch_wr_addr = '0;
  logic [CH_DATA_W-1:0] ch_wr_data = '0;
  logic tb_sch_wr_en = 1'b0;
  logic [ADDR_W-1:0] tb_sch_wr_addr = '0;
  logic [`FSL_INSTR_W-1:0] tb_sch_wr_data = '0;
  logic tb_lm_wr_en = 1'b0;
  logic [ADDR_W-1:0] tb_lm_wr_addr = '0;
  logic [LM_DATA_W-1:0] tb_lm_wr_data = '0;
  logic dec_start = 1'b0;
  bit direct_writes;

  logic sch_wr_en;
  logic [ADDR_W-1:0] sch_wr_addr;
  logic [`FSL_INSTR_W-1:0] sch_wr_data;
  logic lm_wr_en;
  logic [ADDR_W-1:0] lm_wr_addr;
  logic [LM_DATA_W-1:0] lm_wr_data;

  logic crc_ready;
  logic busy;
  logic done;
  logic [`FSL_STATUS_W-1:0] done_status;
  logic [`FSL_A_MAX-1:0] done_payload;
  logic [`FSL_PM_W-1:0] done_metric;
  logic [`FSL_RNTI_IDX_W-1:0] done_rnti_index;

  // construct ports
  logic cons_start = 1'b0;
  logic [`FSL_MODE_W-1:0] cons_mode = '0;
  logic [`FSL_A_W-1:0] cons_a = '0;
  logic [`FSL_E_W-1:0] cons_e = '0;
  logic cons_busy;
  logic cons_done;
  logic [`FSL_N_LOG_W-1:0] cons_n_log;
  logic [`FSL_K_W-1:0] cons_k;
  logic [4:0] cons_crc_len;
  logic [15:0] cons_t_core;
  logic [15:0] cons_t_out;
  logic [31:0] cons_t_cons;
  logic cons_legal;
  logic cons_sch_wr_en;
  logic [ADDR_W-1:0] cons_sch_wr_addr;
  logic [`FSL_INSTR_W-1:0] cons_sch_wr_data;
  logic cons_lm_wr_en;
  logic [ADDR_W-1:0] cons_lm_wr_addr;
  logic [LM_DATA_W-1:0] cons_lm_wr_data;

  always #1 clk = ~clk;

  // schedule and leaf-map source
  assign sch_wr_en = direct_writes ? tb_sch_wr_en : cons_sch_wr_en;
  assign sch_wr_addr = direct_writes ? tb_sch_wr_addr : cons_sch_wr_addr;
  assign sch_wr_data = direct_writes ? tb_sch_wr_data : cons_sch_wr_data;
  assign lm_wr_en = direct_writes ? tb_lm_wr_en : cons_lm_wr_en;
  assign lm_wr_addr = direct_writes ? tb_lm_wr_addr : cons_lm_wr_addr;
  assign lm_wr_data = direct_writes ? tb_lm_wr_data : cons_lm_wr_data;

  // address widths differ per build, so the wide bench buses are cut at the ports
  /* verilator lint_off WIDTH */
  fsl_construct #(
      .DEC_N_MAX(DEC_N_MAX)
  ) u_construct (
      .clk(clk),
      .rst(rst),
      .start(cons_start),
      .mode(cons_mode),
      .a(cons_a),
      .e(cons_e),
      .busy(cons_busy),
      .done(cons_done),
      .n_log(cons_n_log),
      .k(cons_k),
      .crc_len(cons_crc_len),
      .t_core(cons_t_core),
      .t_out(cons_t_out),
      .t_cons(cons_t_cons),
      .sch_wr_en(cons_sch_wr_en),
      .sch_wr_addr(cons_sch_wr_addr),
      .sch_wr_data(cons_sch_wr_data),
      .lm_wr_en(cons_lm_wr_en),
      .lm_wr_addr(cons_lm_wr_addr),
      .lm_wr_data(cons_lm_wr_data),
      .legal(cons_legal)
  );

  fsl_dec #(
      .DEC_N_MAX (DEC_N_MAX),
      .LIST_SIZE (LIST_SIZE),
      .DEC_UPLINK(DEC_UPLINK)
  ) u_dec (
      .clk(clk),
      .rst(rst),
      .load_start(load_start),
      .load_mode(load_mode),
      .load_n_log(load_n_log),
      .load_a(load_a),
      .load_k(load_k),
      .load_crc_len(load_crc_len),
      .load_rnti(load_rnti),
      .load_rnti_count(load_rnti_count),
      .ch_wr_en(ch_wr_en),
      .ch_wr_addr(ch_wr_addr),
      .ch_wr_data(ch_wr_data),
      .sch_wr_en(sch_wr_en),
      .sch_wr_addr(sch_wr_addr),
      .sch_wr_data(sch_wr_data),
      .lm_wr_en(lm_wr_en),
      .lm_wr_addr(lm_wr_addr),
      .lm_wr_data(lm_wr_data),
      .crc_ready(crc_ready),
      .dec_start(dec_start),
      .busy(busy),
      .done(done),
      .done_status(done_status),
      .done_payload(done_payload),
      .done_metric(done_metric),
      .done_rnti_index(done_rnti_index)
  );
  /* verilator lint_on WIDTH */

  // text parsing
  function automatic string trim(string s);
    int first = 0;
    int last = s.len() - 1;
    while (first <= last && (s[first] == " " || s[first] == "\t" || s[first] == "\n" || s[first] == "\r"))
    first++;
    while (last >= first && (s[last] == " " || s[last] == "\t" || s[last] == "\n" || s[last] == "\r"))
    last--;
    if (last < first) return "";
    return s.substr(first, last);
  endfunction

  function automatic bit parse_dec(string s, output int value);
    value = 0;
    if (s.len() == 0) return 0;
    for (int i = 0; i < s.len(); i++) begin
      if (s[i] < "0" || s[i] > "9") return 0;
      value = value * 10 + int'(s[i]) - int'("0");
    end
    return 1;
  endfunction

  function automatic bit parse_hex(string s, output logic [255:0] value);
    value = '0;
    if (s.len() > 2 && s[0] == "0" && (s[1] == "x" || s[1] == "X")) s = s.substr(2, s.len() - 1);
    if (s.len() == 0 || s.len() > 64) return 0;
    for (int i = 0; i < s.len(); i++) begin
      byte ch = s[i];
      int  digit;
      if (ch >= "0" && ch <= "9") digit = int'(ch) - int'("0");
      else if (ch >= "a" && ch <= "f") digit = int'(ch) - int'("a") + 10;
      else if (ch >= "A" && ch <= "F") digit = int'(ch) - int'("A") + 10;
      else return 0;
      value = {value[251:0], 4'(digit)};
    end
    return 1;
  endfunction

  function automatic bit split_key_value(string line, output string key, output string value);
    for (int i = 0; i < line.len(); i++) begin
      if (line[i] == "=") begin
        key   = trim(line.substr(0, i - 1));
        value = i + 1 < line.len() ? trim(line.substr(i + 1, line.len() - 1)) : "";
        return key.len() != 0 && value.len() != 0;
      end
    end
    return 0;
  endfunction

  function automatic void case_error(dec_case c, string message);
    if (c.error.len() == 0) c.error = message;
  endfunction

  function automatic bit is_comment(string line);
    return line.len() == 0 || line[0] == "#";
  endfunction

  function automatic void read_cfg(dec_case c);
    string path = {c.dir, "/cfg.txt"};
    int fd = $fopen(path, "r");
    string line;
    string key;
    string value;
    int number;
    logic [255:0] wide;
    if (fd == 0) begin
      case_error(c, {"cannot open ", path});
      return;
    end
    while ($fgets(
        line, fd
    ) > 0) begin
      line = trim(line);
      if (is_comment(line)) continue;
      if (!split_key_value(line, key, value)) begin
        case_error(c, {"cfg.txt: unparsed line '", line, "'"});
        continue;
      end
      if (key inside {"case", "generator", "mode_name", "rate", "input", "snr_db", "llr_scale",
                      "tx_payload", "tx_rnti", "c_init"})
        continue;
      if (key.len() == 5 && key.substr(0, 3) == "rnti" && key[4] >= "0" && key[4] <= "3") begin
        if (!parse_hex(value, wide) || wide > 256'hffff) case_error(c, {"cfg.txt: bad ", key});
        c.rnti[(int'(key[4])-int'("0"))*`FSL_RNTI_W+:`FSL_RNTI_W] = wide[15:0];
        continue;
      end
      if (!parse_dec(value, number)) begin
        case_error(c, {"cfg.txt: bad value in '", line, "'"});
        continue;
      end
      case (key)
        "mode": c.mode = number;
        "n_log": c.n_log = number;
        "a": c.a = number;
        "k": c.k = number;
        "e": c.e = number;
        "crc_len": c.crc_len = number;
        "list_size": c.list_size = number;
        "rnti_count": c.rnti_count = number;
        "t_core": c.t_core = number;
        "t_out": c.t_out = number;
        "seed", "n_pc", "descramble": ;
        "schedule_length": c.schedule_length = number;
        default: case_error(c, {"cfg.txt: unknown key '", key, "'"});
      endcase
    end
    $fclose(fd);
  endfunction

  function automatic void read_expect(dec_case c);
    string path = {c.dir, "/expect.txt"};
    int fd = $fopen(path, "r");
    string line;
    string key;
    string value;
    int number;
    logic [255:0] wide;
    if (fd == 0) begin
      case_error(c, {"cannot open ", path});
      return;
    end
    while ($fgets(
        line, fd
    ) > 0) begin
      line = trim(line);
      if (is_comment(line)) continue;
      if (!split_key_value(line, key, value)) begin
        case_error(c, {"expect.txt: unparsed line '", line, "'"});
        continue;
      end
      if (key == "payload") begin
        if (!parse_hex(value, wide) || wide >> `FSL_A_MAX != 0)
          case_error(c, "expect.txt: bad payload");
        c.exp_payload  = wide[`FSL_A_MAX-1:0];
        c.have_payload = 1'b1;
        continue;
      end
      if (!parse_dec(value, number)) begin
        case_error(c, {"expect.txt: bad value in '", line, "'"});
        continue;
      end
      case (key)
        "status": c.exp_status = number;
        "metric": c.exp_metric = number;
        "rnti_index": c.exp_rnti_index = number;
        "done_offset": c.done_offset = number;
        default: case_error(c, {"expect.txt: unknown key '", key, "'"});
      endcase
    end
    $fclose(fd);
  endfunction

  function automatic int read_hex_lines(dec_case c, string file, int width,
                                        ref logic [255:0] values[$]);
    string path = {c.dir, "/", file};
    int fd = $fopen(path, "r");
    string line;
    logic [255:0] wide;
    values.delete();
    if (fd == 0) begin
      case_error(c, {"cannot open ", path});
      return 0;
    end
    while ($fgets(
        line, fd
    ) > 0) begin
      line = trim(line);
      if (line.len() == 0) continue;
      if (!parse_hex(line, wide) || (wide >> width) != 0) begin
        case_error(c, {file, ": bad line '", line, "'"});
        continue;
      end
      values.push_back(wide);
    end
    $fclose(fd);
    return values.size();
  endfunction

  function automatic dec_case load_case(string dir);
    dec_case c = new();
    logic [255:0] values[$];
    int n;
    int slash = -1;
    c.dir = dir;
    for (int i = 0; i < dir.len(); i++) if (dir[i] == "/") slash = i;
    c.name = slash >= 0 && slash + 1 < dir.len() ? dir.substr(slash + 1, dir.len() - 1) : dir;

    read_cfg(c);
    read_expect(c);
    void'(read_hex_lines(c, "llr.hex", `FSL_LLR_W, values));
    foreach (values[i]) c.llr.push_back(values[i][`FSL_LLR_W-1:0]);
    void'(read_hex_lines(c, "sched.hex", `FSL_INSTR_W, values));
    foreach (values[i]) c.sched.push_back(values[i][`FSL_INSTR_W-1:0]);
    void'(read_hex_lines(c, "leafmap.hex", `FSL_LMAP_W, values));
    foreach (values[i]) c.lmap.push_back(values[i][`FSL_LMAP_W-1:0]);

    // vector sanity
    if (c.mode < 0 || c.n_log < 0 || c.a < 0 || c.k < 0 || c.crc_len < 0 || c.list_size < 0 ||
        c.rnti_count < 0 || c.t_core < 0 || c.t_out < 0)
      case_error(c, "cfg.txt: missing key");
    if (c.mode != 3 && c.e < 0) case_error(c, "cfg.txt: missing e");
    if (c.exp_status < 0 || c.exp_metric < 0 || c.exp_rnti_index < 0 || c.done_offset < 0 || !c.have_payload)
      case_error(c, "expect.txt: missing key");
    if (c.error.len() != 0) return c;
    if (c.done_offset != c.t_core + c.t_out)
      case_error(c, "vectors: done_offset != t_core + t_out");
    if (c.n_log < 3 || c.n_log > `FSL_N_LOG_MAX) case_error(c, "cfg.txt: n_log out of range");
    if (c.a > `FSL_A_MAX || c.rnti_count > `FSL_RNTI_COUNT || c.mode > 3)
      case_error(c, "cfg.txt: field out of range");
    n = 1 << c.n_log;
    if (c.llr.size() != n)
      case_error(c, $sformatf("llr.hex: %0d lines, expected %0d", c.llr.size(), n));
    if (c.lmap.size() != n)
      case_error(c, $sformatf("leafmap.hex: %0d lines, expected %0d", c.lmap.size(), n));
    foreach (c.llr[i])
    if (c.llr[i] == 8'h80) case_error(c, "llr.hex: -128 is outside the channel range");
    if (c.schedule_length >= 0 && c.schedule_length != c.sched.size())
      case_error(c, "sched.hex: length differs from cfg.txt schedule_length");
    if (c.sched.size() == 0 || c.sched[c.sched.size()-1] != {{(`FSL_INSTR_W - `FSL_OP_W) {1'b0}}, `FSL_OP_END})
      case_error(c, "sched.hex: does not end with END");
    for (int i = 0; i + 1 < c.sched.size(); i++)
    if (c.sched[i][`FSL_INSTR_OP] == `FSL_OP_END)
      case_error(c, "sched.hex: END before the last line");

    // build fit
    if (c.list_size != LIST_SIZE)
      case_error(c, $sformatf("case needs LIST_SIZE %0d, build has %0d", c.list_size, LIST_SIZE));
    if (n > DEC_N_MAX)
      case_error(c, $sformatf("case needs DEC_N_MAX %0d, build has %0d", n, DEC_N_MAX));
    if (c.mode == 2 && DEC_UPLINK == 0) case_error(c, "UCI case needs the uplink build");
    if (c.sched.size() > (1 << $bits(u_dec.sch_wr_addr)))
      case_error(c, $sformatf(
                 "schedule of %0d words exceeds the engine's schedule store", c.sched.size()));
    if ((n + BEAT_LLRS - 1) / BEAT_LLRS > (1 << $bits(u_dec.ch_wr_addr)))
      case_error(c, "channel beats exceed ch_wr_addr");
    if ((n + LM_LEAVES - 1) / LM_LEAVES > (1 << $bits(u_dec.lm_wr_addr)))
      case_error(c, "leaf-map words exceed lm_wr_addr");
    return c;
  endfunction

  // results
  function automatic void fail(dec_job job, string message);
    if (job.messages < MAX_MESSAGES) $display("INFO %s: %s", job.label, message);
    job.messages++;
    if (!job.failed) job.reason = message;
    job.failed = 1'b1;
  endfunction

  function automatic void report(dec_job job);
    if (job.reported) return;
    job.reported = 1'b1;
    if (job.failed) begin
      failed++;
      $display("RESULT FAIL %s: %s (load_start cycle %0d, dec_start cycle %0d)", job.label,
               job.reason, job.load_cyc, job.dec_cyc);
    end else begin
      passed++;
      $display("RESULT PASS %s", job.label);
    end
  endfunction

  function automatic string instr_text(logic [`FSL_INSTR_W-1:0] word);
    return $sformatf(
        "%08h (op %0d stage %0d leaf %0d type %0d cidx %0d)",
        word,
        word[`FSL_INSTR_OP],
        word[`FSL_INSTR_STAGE],
        word[`FSL_INSTR_LEAF],
        word[`FSL_INSTR_LTYPE],
        word[`FSL_INSTR_CIDX]
    );
  endfunction

  function automatic logic [LM_DATA_W-1:0] lm_word(dec_case c, int word);
    logic [LM_DATA_W-1:0] packed_word = '0;
    for (int i = 0; i < LM_LEAVES; i++)
    if (word * LM_LEAVES + i < c.lmap.size())
      packed_word[i*`FSL_LMAP_W+:`FSL_LMAP_W] = c.lmap[word*LM_LEAVES+i];
    return packed_word;
  endfunction

  function automatic logic [CH_DATA_W-1:0] ch_beat(dec_case c, int beat);
    logic [CH_DATA_W-1:0] packed_beat = '0;
    for (int i = 0; i < BEAT_LLRS; i++)
    if (beat * BEAT_LLRS + i < c.llr.size())
      packed_beat[i*`FSL_LLR_W+:`FSL_LLR_W] = c.llr[beat*BEAT_LLRS+i];
    return packed_beat;
  endfunction

  function automatic void check_result(dec_job job);
    dec_case c = job.c;
    int offset = cyc - job.dec_cyc;
    if (cyc != job.exp_cyc)
      fail(job, $sformatf(
           "done at offset %0d, expected %0d (cycle %0d, expected %0d)",
           offset,
           c.done_offset,
           cyc,
           job.exp_cyc
           ));
    if (done_status != c.exp_status[`FSL_STATUS_W-1:0])
      fail(job, $sformatf("status %0d, expected %0d", done_status, c.exp_status));
    for (int j = 0; j < c.a; j++) begin
      if (done_payload[j] !== c.exp_payload[j]) begin
        fail(job, $sformatf(
             "payload bit a_%0d is %0d, expected %0d (payload %0h, expected %0h)",
             j,
             done_payload[j],
             c.exp_payload[j],
             done_payload & ((192'd1 << c.a) - 1),
             c.exp_payload
             ));
        break;
      end
    end
    if (done_metric != c.exp_metric[`FSL_PM_W-1:0])
      fail(job, $sformatf("metric %0d, expected %0d", done_metric, c.exp_metric));
    if (done_rnti_index != c.exp_rnti_index[`FSL_RNTI_IDX_W-1:0])
      fail(job, $sformatf("rnti_index %0d, expected %0d", done_rnti_index, c.exp_rnti_index));
  endfunction

  function automatic void check_construct(dec_job job);
    dec_case c = job.c;
    int n = 1 << c.n_log;
    int words = (n + LM_LEAVES - 1) / LM_LEAVES;
    logic [LM_DATA_W-1:0] expected_word;
    if (!cons_legal) fail(job, "construct: legal is low");
    if (cons_n_log != c.n_log[`FSL_N_LOG_W-1:0])
      fail(job, $sformatf("construct: n_log %0d, expected %0d", cons_n_log, c.n_log));
    if (cons_k != c.k[`FSL_K_W-1:0])
      fail(job, $sformatf("construct: k %0d, expected %0d", cons_k, c.k));
    if (cons_crc_len != c.crc_len[4:0])
      fail(job, $sformatf("construct: crc_len %0d, expected %0d", cons_crc_len, c.crc_len));
    if (cons_t_core != c.t_core[15:0])
      fail(job, $sformatf("construct: t_core %0d, expected %0d", cons_t_core, c.t_core));
    if (cons_t_out != c.t_out[15:0])
      fail(job, $sformatf("construct: t_out %0d, expected %0d", cons_t_out, c.t_out));
    if (cyc - job.cons_start_cyc != cons_t_cons)
      fail(job, $sformatf(
           "construct: done %0d cycles after start, t_cons says %0d",
           cyc - job.cons_start_cyc,
           cons_t_cons
           ));
    for (int i = 0; i < c.sched.size(); i++) begin
      if (!cons_sch_seen.exists(i)) begin
        fail(job, $sformatf(
             "construct: schedule word %0d never written, expected %s", i, instr_text(c.sched[i])));
        break;
      end
      if (cons_sch_seen[i] != c.sched[i]) begin
        fail(job, $sformatf(
             "construct: schedule word %0d is %s, expected %s",
             i,
             instr_text(
                 cons_sch_seen[i]
             ),
             instr_text(
                 c.sched[i]
             )
             ));
        break;
      end
    end
    foreach (cons_sch_seen[i])
    if (i >= c.sched.size()) begin
      fail(job, $sformatf("construct: schedule word %0d written past END", i));
      break;
    end
    for (int w = 0; w < words; w++) begin
      if (!cons_lm_seen.exists(w)) begin
        fail(job, $sformatf("construct: leaf-map word %0d never written", w));
        break;
      end
      expected_word = lm_word(c, w);
      if (cons_lm_seen[w] != expected_word) begin
        for (int i = 0; i < LM_LEAVES; i++)
        if (cons_lm_seen[w][i*`FSL_LMAP_W+:`FSL_LMAP_W] != expected_word[i*`FSL_LMAP_W+:`FSL_LMAP_W]) begin
          fail(job, $sformatf(
               "construct: leaf %0d is %03h, expected %03h",
               w * LM_LEAVES + i,
               cons_lm_seen[w][i*`FSL_LMAP_W+:`FSL_LMAP_W],
               c.lmap[w*LM_LEAVES+i]
               ));
          break;
        end
        break;
      end
    end
    foreach (cons_lm_seen[w])
    if (w >= words) begin
      fail(job, $sformatf("construct: leaf-map word %0d written past N", w));
      break;
    end
  endfunction

  function automatic bit construct_running();
    return cons_runs.size() != 0 && cons_runs[0].cons_start_cyc < cyc;
  endfunction

  function automatic void clear_construct();
    cons_runs.delete();
    cons_sch_seen.delete();
    cons_lm_seen.delete();
  endfunction

  // monitor, sampling each cycle's values at its closing edge
  always @(posedge clk) begin
    dec_job job;
    if (done && !(powerup && rst)) begin
      if (pending.size() == 0) begin
        stray_count++;
        $display("INFO done with no job in flight at cycle %0d", cyc);
      end else begin
        job = pending.pop_front();
        check_result(job);
        report(job);
      end
    end else if (pending.size() != 0 && cyc > pending[0].exp_cyc + LATE_WINDOW) begin
      job = pending.pop_front();
      fail(job, $sformatf(
           "done missing (expected at offset %0d, cycle %0d)", job.c.done_offset, job.exp_cyc));
      report(job);
    end

    if (!rst && (cons_sch_wr_en || cons_lm_wr_en)) begin
      if (!construct_running()) cons_idle_writes++;
      if (cons_sch_wr_en) cons_sch_seen[int'(cons_sch_wr_addr)] = cons_sch_wr_data;
      if (cons_lm_wr_en) cons_lm_seen[int'(cons_lm_wr_addr)] = cons_lm_wr_data;
    end
    if (!rst && cons_done) begin
      if (!construct_running()) cons_idle_writes++;
      else begin
        job = cons_runs.pop_front();
        check_construct(job);
        cons_sch_seen.delete();
        cons_lm_seen.delete();
      end
    end

    cyc <= cyc + 1;
  end

  // pulses last one cycle
  always @(posedge clk) begin
    if (load_start) load_start <= 1'b0;
    if (dec_start) dec_start <= 1'b0;
    if (cons_start) cons_start <= 1'b0;
  end

  // driver, acting at falling edges
  task automatic tick();
    @(negedge clk);
  endtask

  function automatic int random_gap();
    int pick = $urandom_range(15);
    if (pick < 4) return 0;
    if (pick == 15) return $urandom_range(2000, 100);
    return $urandom_range(max_gap, 1);
  endfunction

  function automatic void idle_writes();
    ch_wr_en = 1'b0;
    tb_sch_wr_en = 1'b0;
    tb_lm_wr_en = 1'b0;
    ch_wr_data = CH_DATA_W'({$urandom, $urandom, $urandom, $urandom});
    tb_sch_wr_data = $urandom;
  endfunction

  // called at the falling edge of the cycle that carries load_start, returns at the
  // falling edge of the first cycle in which dec_start may be given, or at abort_cyc
  task automatic load_job(dec_job job, int abort_cyc, output int ready_cyc, output bit ok);
    dec_case c = job.c;
    int n = 1 << c.n_log;
    int beats = (n + BEAT_LLRS - 1) / BEAT_LLRS;
    int lm_words = (n + LM_LEAVES - 1) / LM_LEAVES;
    bit use_construct = c.mode != 3 && bypass_construct == 0;
    int beat = 0;
    int sch_word = 0;
    int lm_index = 0;
    int last_write_cyc;
    int crc_seen_cyc = -1;
    bit construct_finished = !use_construct;
    string construct_state;
    ok = 1'b0;
    ready_cyc = -1;

    job.load_cyc = cyc;
    if (verbose != 0) $display("INFO %s: load_start in cycle %0d", job.label, cyc);
    last_write_cyc = cyc;
    direct_writes = !use_construct;
    load_start = 1'b1;
    load_mode = c.mode[`FSL_MODE_W-1:0];
    load_n_log = c.n_log[`FSL_N_LOG_W-1:0];
    load_a = c.a[`FSL_A_W-1:0];
    load_k = c.k[`FSL_K_W-1:0];
    load_crc_len = c.crc_len[4:0];
    load_rnti = c.rnti;
    load_rnti_count = c.rnti_count[2:0];
    if (use_construct) begin
      cons_start = 1'b1;
      cons_mode = c.mode[`FSL_MODE_W-1:0];
      cons_a = c.a[`FSL_A_W-1:0];
      cons_e = c.e[`FSL_E_W-1:0];
      job.cons_start_cyc = cyc;
      cons_runs.push_back(job);
    end
    idle_writes();
    tick();

    // job parameters are sampled with the start pulses, so scramble them afterwards
    cons_mode = `FSL_MODE_W'($urandom);
    cons_a = `FSL_A_W'($urandom);
    cons_e = `FSL_E_W'($urandom);
    load_mode = `FSL_MODE_W'($urandom);
    load_n_log = `FSL_N_LOG_W'($urandom);
    load_a = `FSL_A_W'($urandom);
    load_k = `FSL_K_W'($urandom);
    load_crc_len = 5'($urandom);
    load_rnti = {$urandom, $urandom};
    load_rnti_count = 3'($urandom);

    forever begin
      if (abort_cyc >= 0 && cyc >= abort_cyc) begin
        idle_writes();
        return;
      end
      if (cyc - job.load_cyc > LOAD_WATCHDOG) begin
        idle_writes();
        if (!use_construct) construct_state = "unused";
        else if (!construct_finished) construct_state = "running";
        else construct_state = "done";
        fail(job, $sformatf(
             "watchdog: load not ready after %0d cycles (beats %0d/%0d, construct %s, crc_ready %0d)",
             LOAD_WATCHDOG,
             beat,
             beats,
             construct_state,
             crc_ready
             ));
        return;
      end
      // construct done and crc_ready both allow dec_start in their own cycle
      if (use_construct && cons_done) construct_finished = 1'b1;
      if (crc_ready && crc_seen_cyc < 0) crc_seen_cyc = cyc;
      if (beat == beats && sch_word == (direct_writes ? c.sched.size() : 0) &&
          lm_index == (direct_writes ? lm_words : 0) && last_write_cyc < cyc && construct_finished &&
          crc_ready) begin
        if (crc_seen_cyc - job.load_cyc > c.a + T_CRC_FIXED)
          fail(job, $sformatf(
               "crc_ready rose %0d cycles after load_start, T_crc is A + %0d = %0d",
               crc_seen_cyc - job.load_cyc,
               T_CRC_FIXED,
               c.a + T_CRC_FIXED
               ));
        idle_writes();
        ready_cyc = cyc;
        ok = 1'b1;
        return;
      end

      idle_writes();
      if (beat < beats && $urandom_range(7) != 0) begin
        ch_wr_en   = 1'b1;
        ch_wr_addr = ADDR_W'(beat);
        ch_wr_data = ch_beat(c, beat);
        beat++;
        last_write_cyc = cyc;
      end
      if (direct_writes && sch_word < c.sched.size() && $urandom_range(7) != 0) begin
        tb_sch_wr_en   = 1'b1;
        tb_sch_wr_addr = ADDR_W'(sch_word);
        tb_sch_wr_data = c.sched[sch_word];
        sch_word++;
        last_write_cyc = cyc;
      end
      if (direct_writes && lm_index < lm_words && $urandom_range(7) != 0) begin
        tb_lm_wr_en   = 1'b1;
        tb_lm_wr_addr = ADDR_W'(lm_index);
        tb_lm_wr_data = lm_word(c, lm_index);
        lm_index++;
        last_write_cyc = cyc;
      end
      tick();
    end
  endtask

  task automatic wait_until(int cycle);
    while (cyc < cycle) tick();
  endtask

  task automatic start_decode(dec_job job);
    dec_start   = 1'b1;
    job.dec_cyc = cyc;
    job.exp_cyc = cyc + job.c.done_offset;
    pending.push_back(job);
    if (verbose != 0) $display("INFO %s: dec_start in cycle %0d", job.label, cyc);
  endtask

  task automatic wait_idle();
    int limit = cyc + LOAD_WATCHDOG;
    while (pending.size() != 0 && cyc < limit) tick();
  endtask

  task automatic recover();
    wait_idle();
    rst = 1'b1;
    clear_construct();
    pending.delete();
    repeat (4) tick();
    rst = 1'b0;
  endtask

  // back-to-back jobs, each loaded into the shadow while the previous one decodes
  task automatic run_cases();
    int load_allowed = cyc;
    int previous_done = -1;
    int ready_cyc;
    bit ok;
    foreach (cases[i]) begin
      dec_job job = new(cases[i], cases[i].name);
      if (cases[i].error.len() != 0) begin
        fail(job, cases[i].error);
        report(job);
        continue;
      end
      wait_until(load_allowed + random_gap());
      load_job(job, -1, ready_cyc, ok);
      if (!ok) begin
        report(job);
        recover();
        load_allowed  = cyc;
        previous_done = -1;
        continue;
      end
      wait_until((ready_cyc > previous_done ? ready_cyc : previous_done) + random_gap());
      start_decode(job);
      previous_done = job.exp_cyc;
      load_allowed  = cyc;
    end
  endtask

  // reset in mid-decode, optionally with the next job's load in flight, then a clean job
  // whose load_start falls on the first cycle after reset
  task automatic run_reset_test(string label, dec_case aborted_case, dec_case clean_case,
                                bit mid_load);
    dec_job aborted = new(aborted_case, {label, "_aborted"});
    dec_job partial = new(clean_case, {label, "_partial"});
    dec_job clean = new(clean_case, label);
    int ready_cyc;
    int reset_cyc;
    int strays;
    int aborted_done;
    bit ok;

    $display("INFO %s: aborted job %s, clean job %s", label, aborted_case.name, clean_case.name);
    wait_idle();
    tick();
    load_job(aborted, -1, ready_cyc, ok);
    if (!ok) begin
      fail(clean, {"aborted job did not load: ", aborted.reason});
      report(clean);
      recover();
      return;
    end
    wait_until(ready_cyc + random_gap());
    start_decode(aborted);
    aborted_done = aborted.exp_cyc;
    reset_cyc = aborted.dec_cyc +
        $urandom_range(aborted_case.done_offset * 3 / 4, aborted_case.done_offset / 4 + 1);
    if (mid_load) begin
      tick();
      load_job(partial, reset_cyc, ready_cyc, ok);
    end
    wait_until(reset_cyc);

    rst = 1'b1;
    pending.delete();
    clear_construct();
    strays = stray_count;
    idle_writes();
    repeat ($urandom_range(6, 1)) tick();
    rst = 1'b0;

    load_job(clean, -1, ready_cyc, ok);
    if (!ok) begin
      report(clean);
      recover();
      return;
    end
    wait_until(ready_cyc + random_gap());
    start_decode(clean);
    wait_idle();
    wait_until((aborted_done > clean.exp_cyc ? aborted_done : clean.exp_cyc) + 64);
    stray_reported += stray_count - strays;
    if (stray_count != strays)
      fail(clean, $sformatf(
           "%0d done pulse(s) after reset with no job in flight (aborted job was due at cycle %0d)",
           stray_count - strays,
           aborted_done
           ));
    report(clean);
  endtask

  initial begin
    string one_case;
    string list_file;
    string line;
    int fd;
    int pick;

    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("max_gap=%d", max_gap));
    void'($value$plusargs("bypass_construct=%d", bypass_construct));
    void'($value$plusargs("reset_test=%d", reset_test));
    void'($value$plusargs("verbose=%d", verbose));
    void'($urandom(seed));

    if ($value$plusargs("case=%s", one_case)) cases.push_back(load_case(one_case));
    if ($value$plusargs("caselist=%s", list_file)) begin
      fd = $fopen(list_file, "r");
      if (fd == 0) $fatal(1, "cannot open case list %s", list_file);
      while ($fgets(
          line, fd
      ) > 0) begin
        line = trim(line);
        if (line.len() != 0) cases.push_back(load_case(line));
      end
      $fclose(fd);
    end
    if (cases.size() == 0) $fatal(1, "no case given (+case=DIR or +caselist=FILE)");
    $display("INFO build DEC_N_MAX %0d LIST_SIZE %0d DEC_UPLINK %0d, %0d case(s), seed %0d%s",
             DEC_N_MAX, LIST_SIZE, DEC_UPLINK, cases.size(), seed,
             bypass_construct != 0 ? ", construct bypassed" : "");

    idle_writes();
    repeat (8) tick();
    rst = 1'b0;
    powerup = 1'b0;

    run_cases();

    if (reset_test != 0) begin
      dec_case usable[$];
      foreach (cases[i]) if (cases[i].error.len() == 0) usable.push_back(cases[i]);
      if (usable.size() == 0) begin
        $display("RESULT FAIL reset_mid_decode: no loadable case");
        failed++;
      end else begin
        pick = $urandom_range(usable.size() - 1);
        run_reset_test("reset_mid_decode", usable[pick], usable[(pick+1)%usable.size()], 1'b0);
        pick = $urandom_range(usable.size() - 1);
        run_reset_test("reset_mid_decode_and_load", usable[pick], usable[(pick+1)%usable.size()],
                       1'b1);
      end
    end

    wait_idle();
    repeat (64) tick();
    if (stray_count != stray_reported) begin
      $display("RESULT FAIL stray_done: %0d done pulse(s) with no job in flight",
               stray_count - stray_reported);
      failed++;
    end
    if (cons_idle_writes != 0) begin
      $display(
          "RESULT FAIL construct_idle: %0d schedule/leaf-map write or done cycle(s) outside a construct run",
          cons_idle_writes);
      failed++;
    end
    foreach (pending[i]) begin
      fail(pending[i], "simulation ended before done");
      report(pending[i]);
    end
    $display("SUMMARY %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
