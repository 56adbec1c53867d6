// Directed smoke test of the L1: miss and fill, hit, drain, dirty eviction with PUTM, snoops.
// Count every mismatch so that the final line is printed only by a clean run.
`define DC_ERROR(args) \
  begin \
    error_count++; \
    $error args; \
  end

module tb;

  `include "lk_defs.vh"

  int error_count = 0;

  localparam int LW = LK_LINE_W;
  localparam int LINE_BITS = 512;
  localparam int L2_DEFAULT_LATENCY = 20;
  localparam int WATCHDOG = 60000;
  localparam int RANDOM_CYCLES = 8000;

  localparam bit [1:0] RSP_GRANT = 2'd0;
  localparam bit [1:0] RSP_NOTOWN = 2'd1;
  localparam bit [1:0] RSP_LEAVING = 2'd2;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  initial #1 rst_n = 1'b0;
  always #5 clk = ~clk;

  // DUT PORTS
  logic [1:0] dc_ld_valid_s1;
  logic [17:0] dc_ld_index_s1;
  logic [1:0] dc_ld_valid_s2;
  logic [1:0] dc_ld_thread_s2;
  logic [79:0] dc_ld_pa_s2;
  logic [1:0] dc_ld_xlat_s2;
  wire [1:0] dc_ld_hit_s3;
  wire [1:0] dc_ld_replay_s4;
  wire [5:0] dc_ld_reason_s4;
  wire [7:0] dc_ld_mshr_s4;
  wire [127:0] dc_ld_word_s4;
  wire [1:0] dc_ld_miss_s4;
  wire [1:0] dc_ld_thread_s4;
  logic [1:0] thread_active;
  wire [7:0] dc_mshr_count;
  wire [1:0] dc_mshr_free;
  wire dc_fill_done_valid;
  wire [3:0] dc_fill_done_mshr;
  logic sb_dc_lock_valid;
  wire dc_sb_lock_ready;
  logic [3:0] sb_dc_lock_entry;
  logic sb_dc_lock_thread;
  logic sb_dc_lock_sc;
  logic [LW-1:0] sb_dc_lock_line;
  logic [7:0] sb_dc_lock_rd_banks;
  wire dc_sb_lock_rsp_valid;
  wire [3:0] dc_sb_lock_rsp_entry;
  wire [1:0] dc_sb_lock_rsp_status;
  wire [511:0] dc_sb_lock_rsp_data;
  logic sb_dc_wr_valid;
  wire dc_sb_wr_ready;
  logic [3:0] sb_dc_wr_entry;
  logic sb_dc_wr_thread;
  logic [LW-1:0] sb_dc_wr_line;
  logic [7:0] sb_dc_wr_banks;
  logic [63:0] sb_dc_wr_mask;
  logic [511:0] sb_dc_wr_data;
  wire dc_sb_wr_done_valid;
  wire [3:0] dc_sb_wr_done_entry;
  logic sb_own_valid;
  wire [1:0] dc_sb_own_ready;
  logic sb_own_thread;
  logic [LW-1:0] sb_own_line;
  wire dc_sb_own_done_valid;
  wire [LW-1:0] dc_sb_own_done_line;
  wire [7:0] dc_sb_bank_busy;
  logic [1:0] sb_dc_hold_valid;
  logic [2*LW-1:0] sb_dc_hold_line;
  wire [1:0] dc_sb_hold_snoop;
  logic dis_lev_ready;
  wire dc_sb_lev_valid;
  wire [LW-1:0] dc_sb_lev_line;
  wire dc_sb_lev_inv;
  wire dc_sbw_valid;
  wire dc_sbw_thread;
  wire [LW-1:0] dc_sbw_line;
  wire l2_req_valid;
  logic l2_req_ready;
  wire [1:0] l2_req_opcode;
  wire [3:0] l2_req_id;
  wire [LW-1:0] l2_req_line;
  wire l2_req_beat;
  wire [255:0] l2_req_data;
  logic l2_rsp_valid;
  logic [1:0] l2_rsp_opcode;
  logic [3:0] l2_rsp_id;
  logic [1:0] l2_rsp_grant;
  logic l2_rsp_beat;
  logic [255:0] l2_rsp_data;
  logic snp_valid;
  wire snp_ready;
  logic snp_opcode;
  logic [LW-1:0] snp_line;
  wire snp_rsp_valid;
  logic snp_rsp_ready;
  wire [1:0] snp_rsp_opcode;
  wire [3:0] snp_rsp_id;
  wire snp_rsp_beat;
  wire [255:0] snp_rsp_data;

  lk_dc dut (.*);

  // REFERENCE MEMORY
  // The L2 memory and the expected content of every line this test touches.
  bit [LINE_BITS-1:0] l2_mem[bit [LW-1:0]];
  bit [LINE_BITS-1:0] expect_mem[bit [LW-1:0]];

  function automatic bit [LINE_BITS-1:0] initial_line(bit [LW-1:0] line);
    bit [LINE_BITS-1:0] value;
    for (int word = 0; word < 8; word++) begin
      value[word*64+:64] = {line[31:0], 16'hc0de, 13'd0, word[2:0]} ^ 64'h5a5a_0000_0000_0000;
    end
    return value;
  endfunction

  function automatic bit [LINE_BITS-1:0] mem_line(bit [LW-1:0] line);
    if (!l2_mem.exists(line)) l2_mem[line] = initial_line(line);
    return l2_mem[line];
  endfunction

  function automatic bit [LINE_BITS-1:0] expected_line(bit [LW-1:0] line);
    if (!expect_mem.exists(line)) expect_mem[line] = initial_line(line);
    return expect_mem[line];
  endfunction

  // L2 MODEL
  // The L2 is the directory: it records what this L1 holds, serves requests after a latency,
  // reads the line when the data leaves, and drops a PUTM from an L1 that is no longer owner.
  typedef enum {
    DIR_I,
    DIR_S,
    DIR_OWNER
  } dir_t;

  typedef struct {
    int due;
    bit [1:0] opcode;  // response
    bit [2:0] request;
    bit [3:0] id;
    bit [LW-1:0] line;
    bit beat;
  } response_t;

  response_t responses[$];
  dir_t l1_dir[bit [LW-1:0]];
  int grant_window[bit [LW-1:0]];  // grants sent and not yet acknowledged
  bit [LW-1:0] open_line[16];
  bit open_valid[16];
  bit awaiting_ack[16];
  bit [LW-1:0] ack_line[16];
  bit [255:0] putm_beat0[16];
  bit putm_half[16];
  bit [1:0] data_grant[16];
  bit [255:0] data_beat1[16];
  int cycle = 0;
  int putm_count = 0;
  bit [LW-1:0] last_putm_line;
  int putm_dropped = 0;
  int grantack_count = 0;
  int upgrade_count = 0;
  int upgrade_as_data = 0;
  int leaving_count = 0;
  int l2_latency = L2_DEFAULT_LATENCY;
  bit snoop_answered = 1'b0;
  bit snoop_busy = 1'b0;
  bit [LW-1:0] snoop_line;
  bit random_grants = 1'b0;
  bit [1:0] grant_for_gets = LK_MESI_E;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic dir_t dir_of(bit [LW-1:0] line);
    return l1_dir.exists(line) ? l1_dir[line] : DIR_I;
  endfunction

  function automatic bit in_grant_window(bit [LW-1:0] line);
    return grant_window.exists(line) && grant_window[line] > 0;
  endfunction

  task automatic queue_response(bit [2:0] request, bit [3:0] id, bit [LW-1:0] line, int delay);
    response_t rsp;
    rsp.due = cycle + delay;
    rsp.opcode = request == LK_L2_PUTM ? LK_L2_PUTACK : LK_L2_DATA;
    rsp.request = request;
    rsp.id = id;
    rsp.line = line;
    rsp.beat = 1'b0;
    responses.push_back(rsp);
  endtask

  always @(posedge clk) begin : take_request
    if (rst_n && l2_req_valid && l2_req_ready) begin
      case (l2_req_opcode)
        LK_L2_GETS, LK_L2_GETM, LK_L2_UPGRADE: begin
          if (l2_req_id >= 12) `DC_ERROR(("L2: request with writeback id %0d", l2_req_id))
          if (open_valid[l2_req_id]) `DC_ERROR(("L2: id %0d reused while open", l2_req_id))
          for (int id = 0; id < 12; id++) begin
            if (open_valid[id] && open_line[id] == l2_req_line)
              `DC_ERROR(("L2: second request open for line %h", l2_req_line))
          end
          if (l2_req_opcode == LK_L2_UPGRADE) upgrade_count++;
          open_valid[l2_req_id] = 1'b1;
          open_line[l2_req_id]  = l2_req_line;
          queue_response(l2_req_opcode, l2_req_id, l2_req_line, l2_latency);
        end
        LK_L2_PUTM: begin
          if (l2_req_id < 12 || l2_req_id > 13) `DC_ERROR(("L2: PUTM with id %0d", l2_req_id))
          if (l2_req_beat == 1'b0) begin
            if (putm_half[l2_req_id]) `DC_ERROR(("L2: PUTM beat 0 twice"))
            putm_beat0[l2_req_id] = l2_req_data;
            putm_half[l2_req_id]  = 1'b1;
          end else begin
            if (!putm_half[l2_req_id]) `DC_ERROR(("L2: PUTM beat 1 without beat 0"))
            putm_half[l2_req_id] = 1'b0;
            if (dir_of(l2_req_line) == DIR_OWNER) begin
              l2_mem[l2_req_line] = {l2_req_data, putm_beat0[l2_req_id]};
              l1_dir[l2_req_line] = DIR_I;
              putm_count++;
              last_putm_line = l2_req_line;
            end else begin
              putm_dropped++;
            end
            queue_response(LK_L2_PUTM, l2_req_id, l2_req_line, 4);
          end
        end
      endcase
    end
  end

  // GRANTACK rides the snoop response channel.
  always @(posedge clk) begin : take_grantack
    if (rst_n && snp_rsp_valid && snp_rsp_ready && snp_rsp_opcode == LK_SNPRSP_GRANTACK) begin
      if (snp_rsp_id >= 12 || !awaiting_ack[snp_rsp_id])
        `DC_ERROR(("L2: GRANTACK for id %0d without a grant", snp_rsp_id))
      awaiting_ack[snp_rsp_id] = 1'b0;
      open_valid[snp_rsp_id]   = 1'b0;
      grant_window[ack_line[snp_rsp_id]]--;
      grantack_count++;
    end
  end

  // One response per cycle, each after its due cycle. The grant is decided when it leaves.
  always @(negedge clk) begin : drive_response
    response_t rsp;
    bit [LINE_BITS-1:0] value;
    l2_rsp_valid = 1'b0;
    if (rst_n && responses.size() > 0 && responses[0].due <= cycle &&
        !(snoop_busy && responses[0].line == snoop_line && responses[0].opcode == LK_L2_DATA &&
          !responses[0].beat)) begin
      rsp = responses.pop_front();
      l2_rsp_valid = 1'b1;
      l2_rsp_id = rsp.id;
      l2_rsp_beat = rsp.beat;
      l2_rsp_grant = LK_MESI_I;
      l2_rsp_data = '0;
      l2_rsp_opcode = rsp.opcode;
      if (rsp.opcode == LK_L2_DATA && rsp.beat) begin
        l2_rsp_grant = data_grant[rsp.id];
        l2_rsp_data  = data_beat1[rsp.id];
      end else if (rsp.opcode == LK_L2_DATA) begin
        if (rsp.request == LK_L2_UPGRADE && dir_of(rsp.line) != DIR_S) upgrade_as_data++;
        if (rsp.request == LK_L2_UPGRADE && dir_of(rsp.line) == DIR_S) begin
          l2_rsp_opcode = LK_L2_UPGRADEACK;
          l2_rsp_grant = LK_MESI_M;
          l1_dir[rsp.line] = DIR_OWNER;
        end else begin
          value = mem_line(rsp.line);
          if (rsp.request == LK_L2_GETS) begin
            if (random_grants)
              data_grant[rsp.id] = ($urandom_range(0, 1) != 0) ? LK_MESI_E : LK_MESI_S;
            else data_grant[rsp.id] = grant_for_gets;
          end else begin
            data_grant[rsp.id] = LK_MESI_M;
          end
          l1_dir[rsp.line] = data_grant[rsp.id] == LK_MESI_S ? DIR_S : DIR_OWNER;
          l2_rsp_grant = data_grant[rsp.id];
          l2_rsp_data = value[255:0];
          data_beat1[rsp.id] = value[511:256];
          rsp.beat = 1'b1;
          rsp.due = cycle + 1;
          responses.push_front(rsp);
        end
        if (!grant_window.exists(rsp.line)) grant_window[rsp.line] = 0;
        grant_window[rsp.line]++;
        ack_line[rsp.id] = rsp.line;
        if (l2_rsp_opcode == LK_L2_UPGRADEACK) awaiting_ack[rsp.id] = 1'b1;
      end
      if (rsp.opcode == LK_L2_DATA && l2_rsp_beat) awaiting_ack[rsp.id] = 1'b1;
    end
  end

  // LOAD PIPE DRIVER
  typedef enum {
    OUT_HIT,
    OUT_MISS,
    OUT_BANK,
    OUT_MSHR
  } outcome_t;

  typedef struct {
    bit [3:0] mshr;
    int stage3;
  } wake_wait_t;

  wake_wait_t wake_waits[$];
  int last_fill[16];
  int last_miss_cycle;

  always @(posedge clk) begin
    if (rst_n && dc_fill_done_valid) begin
      last_fill[dc_fill_done_mshr] = cycle;
      for (int index = wake_waits.size() - 1; index >= 0; index--) begin
        if (wake_waits[index].mshr == dc_fill_done_mshr && wake_waits[index].stage3 <= cycle) begin
          wake_waits.delete(index);
        end
      end
    end
  end

  task automatic check_wakes();
    foreach (wake_waits[index]) begin
      `DC_ERROR(
          ("load that waits on MSHR %0d from cycle %0d was never woken", wake_waits[index].mshr,
                 wake_waits[index].stage3))
    end
    wake_waits.delete();
  endtask

  task automatic load_on(input int pipe, input bit [39:0] pa, input bit thread, input bit xlat,
                         output outcome_t outcome, output bit [63:0] data, output bit [3:0] mshr);
    int stage3_cycle;
    bit hit_s3;
    @(negedge clk);
    dc_ld_valid_s1[pipe] = 1'b1;
    dc_ld_index_s1[pipe*9+:9] = pa[11:3];
    @(negedge clk);
    dc_ld_valid_s1[pipe] = 1'b0;
    dc_ld_valid_s2[pipe] = 1'b1;
    dc_ld_thread_s2[pipe] = thread;
    dc_ld_pa_s2[pipe*40+:40] = pa;
    dc_ld_xlat_s2[pipe] = xlat;
    @(negedge clk);
    dc_ld_valid_s2[pipe] = 1'b0;
    stage3_cycle = cycle;
    hit_s3 = dc_ld_hit_s3[pipe];
    @(negedge clk);
    data = dc_ld_word_s4[pipe*64+:64];
    mshr = dc_ld_mshr_s4[pipe*4+:4];
    if (!dc_ld_replay_s4[pipe]) outcome = OUT_HIT;
    else if (dc_ld_reason_s4[pipe*3+:3] == LK_RPL_MISS) outcome = OUT_MISS;
    else if (dc_ld_reason_s4[pipe*3+:3] == LK_RPL_BANK) outcome = OUT_BANK;
    else if (dc_ld_reason_s4[pipe*3+:3] == LK_RPL_MSHR) outcome = OUT_MSHR;
    else `DC_ERROR(("load %h: replay reason %0d", pa, dc_ld_reason_s4[pipe*3+:3]))
    // Stage 3 shows the tag hit that the outcome implies.
    if (xlat && (outcome == OUT_HIT && !hit_s3 || (outcome == OUT_MISS || outcome == OUT_MSHR) && hit_s3))
      `DC_ERROR(("load %h: outcome %0d after a stage 3 tag hit of %b", pa, outcome, hit_s3))
    // A load that waits on an MSHR must see its fill done in its stage 3 cycle or later.
    if (outcome == OUT_MISS && xlat && last_fill[mshr] < stage3_cycle) begin
      wake_waits.push_back('{mshr, stage3_cycle});
    end
    last_miss_cycle = stage3_cycle;
  endtask

  task automatic load(input bit [39:0] pa, input bit thread, output outcome_t outcome,
                      output bit [63:0] data, output bit [3:0] mshr);
    load_on(0, pa, thread, 1'b1, outcome, data, mshr);
  endtask

  // A load that misses waits for its fill and must then hit with the expected word.
  task automatic load_until_hit(input bit [39:0] pa, output int misses);
    outcome_t outcome;
    bit [63:0] data;
    bit [3:0] mshr;
    bit [LINE_BITS-1:0] line_value;
    misses = 0;
    for (int attempt = 0; attempt < 20; attempt++) begin
      load(pa, 1'b0, outcome, data, mshr);
      if (outcome == OUT_HIT) begin
        line_value = expected_line(pa[39:6]);
        if (data !== line_value[pa[5:3]*64+:64]) begin
          `DC_ERROR(("load %h: data %h, expected %h", pa, data, line_value[pa[5:3]*64+:64]))
        end
        return;
      end
      if (outcome == OUT_MISS) begin
        misses++;
        wait_fill(mshr);
      end
    end
    `DC_ERROR(("load %h never hit", pa))
  endtask

  task automatic wait_fill(input bit [3:0] mshr);
    int waited = 0;
    int since = last_miss_cycle;
    while (last_fill[mshr] < since && waited < 500) begin
      @(posedge clk);
      #1;
      waited++;
    end
    if (waited >= 500) `DC_ERROR(("no fill done for MSHR %0d", mshr))
  endtask

  // Both pipes in one cycle, thread 0, lines already present.
  task automatic pair_loads(input bit [39:0] pa0, input bit [39:0] pa1, input bit both_served);
    bit [LINE_BITS-1:0] value;
    @(negedge clk);
    dc_ld_valid_s1 = 2'b11;
    dc_ld_index_s1 = {pa1[11:3], pa0[11:3]};
    @(negedge clk);
    dc_ld_valid_s1 = 2'b00;
    dc_ld_valid_s2 = 2'b11;
    dc_ld_thread_s2 = 2'b00;
    dc_ld_pa_s2 = {pa1, pa0};
    dc_ld_xlat_s2 = 2'b11;
    @(negedge clk);
    dc_ld_valid_s2 = 2'b00;
    @(negedge clk);
    value = expected_line(pa0[39:6]);
    if (dc_ld_replay_s4[0] || dc_ld_word_s4[63:0] !== value[pa0[5:3]*64+:64]) begin
      `DC_ERROR(("pipe 0 of a pair: replay %b data %h", dc_ld_replay_s4[0], dc_ld_word_s4[63:0]))
    end
    value = expected_line(pa1[39:6]);
    if (both_served && (dc_ld_replay_s4[1] || dc_ld_word_s4[127:64] !== value[pa1[5:3]*64+:64])) begin
      `DC_ERROR(
          ("pipe 1 of a pair on one row: replay %b data %h", dc_ld_replay_s4[1], dc_ld_word_s4[127:64]))
    end
    if (!both_served && !(dc_ld_replay_s4[1] && dc_ld_reason_s4[5:3] == LK_RPL_BANK)) begin
      `DC_ERROR(("pipe 1 of a bank conflict did not replay with BANK"))
    end
  endtask

  // STORE BUFFER DRIVER
  task automatic own(input bit [LW-1:0] line, input bit thread = 1'b0);
    int waited = 0;
    @(negedge clk);
    while (!dc_sb_own_ready[thread]) @(negedge clk);
    sb_own_valid  = 1'b1;
    sb_own_thread = thread;
    sb_own_line   = line;
    @(posedge clk);
    @(negedge clk);
    sb_own_valid = 1'b0;
    do begin
      @(posedge clk);
      waited++;
    end while (!(dc_sb_own_done_valid && dc_sb_own_done_line == line) && waited < 500);
    if (waited >= 500) `DC_ERROR(("no ownership done for line %h", line))
  endtask

  task automatic lock(input bit [3:0] entry, input bit [LW-1:0] line, input bit [7:0] banks,
                      output bit [1:0] status, output bit [511:0] data, input bit thread = 1'b0,
                      input bit sc = 1'b0);
    int waited = 0;
    @(negedge clk);
    sb_dc_lock_valid = 1'b1;
    sb_dc_lock_entry = entry;
    sb_dc_lock_thread = thread;
    sb_dc_lock_sc = sc;
    sb_dc_lock_line = line;
    sb_dc_lock_rd_banks = banks;
    do @(posedge clk); while (!dc_sb_lock_ready);
    @(negedge clk);
    sb_dc_lock_valid = 1'b0;
    do begin
      @(posedge clk);
      waited++;
    end while (!(dc_sb_lock_rsp_valid && dc_sb_lock_rsp_entry == entry) && waited < 500);
    if (waited >= 500) `DC_ERROR(("no lock answer for entry %0d", entry))
    status = dc_sb_lock_rsp_status;
    data   = dc_sb_lock_rsp_data;
  endtask

  task automatic write(input bit [3:0] entry, input bit [LW-1:0] line, input bit [7:0] banks,
                       input bit [511:0] data);
    int waited = 0;
    @(negedge clk);
    sb_dc_wr_valid  = 1'b1;
    sb_dc_wr_entry  = entry;
    sb_dc_wr_thread = 1'b0;
    sb_dc_wr_line   = line;
    sb_dc_wr_banks  = banks;
    sb_dc_wr_mask   = '1;
    sb_dc_wr_data   = data;
    do @(posedge clk); while (!dc_sb_wr_ready);
    @(negedge clk);
    sb_dc_wr_valid = 1'b0;
    do begin
      @(posedge clk);
      waited++;
    end while (!(dc_sb_wr_done_valid && dc_sb_wr_done_entry == entry) && waited < 500);
    if (waited >= 500) `DC_ERROR(("no write done for entry %0d", entry))
    for (int bank = 0; bank < 8; bank++) begin
      if (banks[bank]) expect_mem[line][bank*64+:64] = data[bank*64+:64];
    end
  endtask

  // Ownership, lock with a read of every word, and a write of new words into two banks.
  task automatic store_line(input bit [LW-1:0] line, input bit [3:0] entry);
    bit [1:0] status;
    bit [511:0] data;
    bit [511:0] new_data;
    bit [LINE_BITS-1:0] current;
    own(line);
    lock(entry, line, 8'hff, status, data);
    if (status != RSP_GRANT) `DC_ERROR(("lock of owned line %h answered %0d", line, status))
    current = expected_line(line);
    if (data !== current) `DC_ERROR(("lock data of line %h differs", line))
    new_data = data;
    new_data[64+:64] = {line[31:0], 32'hfeed_0001};
    new_data[320+:64] = {line[31:0], 32'hfeed_0005};
    write(entry, line, 8'b0010_0010, new_data);
  endtask

  // SNOOP DRIVER
  task automatic snoop_any(input bit opcode, input bit [LW-1:0] line, input bit any_answer,
                           input bit expect_data);
    bit [511:0] data;
    int beats = 0;
    int waited = 0;
    bit owner;
    @(negedge clk);
    snp_valid = 1'b1;
    snoop_answered = 1'b0;
    snp_opcode = opcode;
    snp_line = line;
    do @(posedge clk); while (!snp_ready);
    owner = dir_of(line) == DIR_OWNER;
    @(negedge clk);
    snp_valid  = 1'b0;
    snoop_line = line;
    snoop_busy = 1'b1;
    while (beats < (expect_data ? 2 : 1) && waited < 500) begin
      @(posedge clk);
      waited++;
      if (snp_rsp_valid && snp_rsp_ready && snp_rsp_opcode != LK_SNPRSP_GRANTACK) begin
        snoop_answered = 1'b1;
        if (any_answer && beats == 0) expect_data = snp_rsp_opcode == LK_SNPRSP_ACKDATA;
        if (snp_rsp_opcode != (expect_data ? LK_SNPRSP_ACKDATA : LK_SNPRSP_ACK)) begin
          `DC_ERROR(("snoop %h: response %0d, expected %0d", line, snp_rsp_opcode, expect_data))
        end
        if (snp_rsp_beat != beats[0])
          `DC_ERROR(("snoop %h: beat %0d out of order", line, snp_rsp_beat))
        data[beats*256+:256] = snp_rsp_data;
        beats++;
      end
    end
    if (waited >= 500) `DC_ERROR(("snoop %h: no response", line))
    snoop_busy = 1'b0;
    if (dir_of(line) == DIR_OWNER && opcode == LK_SNP_SHARED) l1_dir[line] = DIR_S;
    if (opcode == LK_SNP_INV) l1_dir[line] = DIR_I;
    // An L1 that is no longer owner can still answer from a writeback buffer. The L2 drops
    // that data, as it drops a PUTM from a former owner.
    if (expect_data && owner) begin
      if (data !== expected_line(line))
        `DC_ERROR(("snoop %h: ACKDATA differs from the expected line", line))
      l2_mem[line] = data;
    end
  endtask

  task automatic snoop(input bit opcode, input bit [LW-1:0] line, input bit expect_data);
    snoop_any(opcode, line, 1'b0, expect_data);
  endtask

  // RANDOM PHASE
  // Loads on both pipes, drains and snoops on sixteen lines of two sets. A load is checked
  // only when its line saw no write from its stage 1 to its check.
  bit [LW-1:0] pool[16];
  int unstable[bit [LW-1:0]];
  int changes[bit [LW-1:0]];
  bit random_running = 1'b0;
  bit hold_thread;
  int hold_left;
  int checked_hits = 0;
  int drain_count = 0;
  int snoop_count = 0;

  function automatic int changes_of(bit [LW-1:0] line);
    return changes.exists(line) ? changes[line] : 0;
  endfunction

  function automatic bit busy_line(bit [LW-1:0] line);
    return unstable.exists(line) && unstable[line] > 0;
  endfunction

  task automatic random_loads(input int pipe);
    outcome_t outcome;
    bit [63:0] data;
    bit [3:0] mshr;
    bit [LW-1:0] line;
    bit [39:0] pa;
    bit [LINE_BITS-1:0] value;
    int changes_before;
    bit busy_before;
    while (random_running) begin
      line = pool[$urandom_range(0, 15)];
      pa = {line, 3'($urandom_range(0, 7)), 3'b000};
      changes_before = changes_of(line);
      busy_before = busy_line(line);
      load_on(pipe, pa, 1'($urandom_range(0, 1)), $urandom_range(0, 3) != 0, outcome, data, mshr);
      if (outcome == OUT_HIT && !busy_before && !busy_line(
              line
          ) && changes_of(
              line
          ) == changes_before) begin
        value = expected_line(line);
        checked_hits++;
        if (data !== value[pa[5:3]*64+:64]) begin
          `DC_ERROR(
              ("random load %h on pipe %0d: data %h, expected %h", pa, pipe, data, value[pa[5:3]*64+:64]))
        end
      end
      repeat ($urandom_range(0, 2)) @(posedge clk);
    end
  endtask

  task automatic random_drains();
    bit [LW-1:0] line;
    bit [3:0] entry;
    bit [1:0] status;
    bit [511:0] data;
    bit [511:0] new_data;
    bit [7:0] banks;
    int tries;
    while (random_running) begin
      line  = pool[$urandom_range(0, 15)];
      entry = 4'($urandom_range(0, 15));
      tries = 0;
      do begin
        lock(entry, line, 8'hff, status, data);
        if (status == RSP_NOTOWN) own(line);
        else if (status != RSP_GRANT) begin
          leaving_count++;
          repeat (7) @(posedge clk);
        end
        tries++;
      end while (status != RSP_GRANT && tries < 40);
      if (status != RSP_GRANT) `DC_ERROR(("line %h never granted to a drain", line))
      if (data !== expected_line(line)) `DC_ERROR(("lock data of line %h differs", line))
      banks = 8'($urandom_range(1, 255));
      for (int word = 0; word < 16; word++) new_data[word*32+:32] = $urandom();
      if (!unstable.exists(line)) unstable[line] = 0;
      unstable[line]++;
      write(entry, line, banks, new_data);
      drain_count++;
      repeat (2) @(posedge clk);
      unstable[line]--;
      changes[line] = changes_of(line) + 1;
      repeat ($urandom_range(0, 6)) @(posedge clk);
    end
  endtask

  task automatic random_snoops();
    bit [LW-1:0] line;
    bit opcode;
    while (random_running) begin
      repeat ($urandom_range(5, 40)) @(posedge clk);
      line = pool[$urandom_range(0, 15)];
      // the L2 holds back grants of the line from here, as it serializes each line
      @(negedge clk);
      #1;
      if (in_grant_window(line)) continue;
      snoop_line = line;
      snoop_busy = 1'b1;
      opcode = 1'($urandom_range(0, 1));
      snoop_any(opcode, line, 1'b1, 1'b0);
      snoop_count++;
      // another core writes the line after taking it away, before the L2 serves it again
      if (opcode == LK_SNP_INV && $urandom_range(0, 1) != 0) begin
        for (int word = 0; word < 16; word++) l2_mem[line][word*32+:32] = $urandom();
        expect_mem[line] = l2_mem[line];
        changes[line] = changes_of(line) + 1;
      end
    end
  endtask

  task automatic random_threads();
    while (random_running) begin
      repeat ($urandom_range(20, 200)) @(posedge clk);
      thread_active = 2'($urandom_range(0, 3));
    end
  endtask

  // Backpressure on the L2 channels, probe queue stalls and LR holds of up to 64 cycles.
  task automatic random_partners();
    while (random_running) begin
      @(negedge clk);
      l2_req_ready  = $urandom_range(0, 3) != 0;
      snp_rsp_ready = $urandom_range(0, 3) != 0;
      dis_lev_ready = $urandom_range(0, 7) != 0;
      if (sb_dc_hold_valid == 2'b00 && $urandom_range(0, 99) == 0) begin
        hold_thread = 1'($urandom_range(0, 1));
        sb_dc_hold_line[hold_thread*LW+:LW] = pool[$urandom_range(0, 15)];
        sb_dc_hold_valid[hold_thread] = 1'b1;
        hold_left = $urandom_range(1, 64);
      end else if (sb_dc_hold_valid != 2'b00) begin
        hold_left--;
        if (hold_left == 0) sb_dc_hold_valid = 2'b00;
      end
    end
    @(negedge clk);
    l2_req_ready = 1'b1;
    snp_rsp_ready = 1'b1;
    dis_lev_ready = 1'b1;
    sb_dc_hold_valid = 2'b00;
  endtask

  task automatic random_phase();
    int misses;
    for (int index = 0; index < 16; index++) begin
      pool[index] = 34'h0_0abc_0040 + (index % 2) + ((index / 2) << 8);
    end
    random_grants  = 1'b1;
    random_running = 1'b1;
    fork
      random_loads(0);
      random_loads(1);
      random_drains();
      random_snoops();
      random_threads();
      random_partners();
      begin
        repeat (RANDOM_CYCLES) @(posedge clk);
        random_running = 1'b0;
      end
    join
    repeat (300) @(posedge clk);
    check_wakes();
    for (int index = 0; index < 16; index++) begin
      load_until_hit({pool[index], 6'h38}, misses);
    end
    if (checked_hits < 200 || drain_count < 50 || snoop_count < 50) begin
      `DC_ERROR(
          ("random phase too thin: %0d hits checked, %0d drains, %0d snoops", checked_hits, drain_count, snoop_count))
    end
    $display("random phase: %0d hits checked, %0d drains, %0d snoops, %0d PUTM, %0d dropped",
             checked_hits, drain_count, snoop_count, putm_count, putm_dropped);
    $display("random phase: %0d UPGRADE, %0d answered with DATA, %0d LEAVING answers",
             upgrade_count, upgrade_as_data, leaving_count);
  endtask

  // REPLACEMENT ORDER
  // Four dirty lines fill one set, way k by the invalid-way rule. Loads touch every way in a
  // chosen order, and the next ownership miss must evict the victim of the PLRU tree of the
  // note: bit 0 picks the pair (0 for ways 0 and 1), bits 1 and 2 the way in each pair.
  task automatic plru_phase();
    bit [LW-1:0] way_line[4];
    bit [LW-1:0] next_line;
    bit [2:0] tree;
    int order[4][4] = '{'{3, 2, 1, 0}, '{1, 0, 3, 2}, '{2, 3, 0, 1}, '{0, 1, 2, 3}};
    int victim;
    int misses;
    int putms_before;
    int waited;
    bit [3:0] victims_seen = 4'b0000;
    for (int way = 0; way < 4; way++) begin
      way_line[way] = 34'h0_0aaa_0013 + (way << 8);
      own(way_line[way]);
    end
    next_line = 34'h0_0aaa_0413;
    for (int round = 0; round < 4; round++) begin
      tree = 3'b000;
      for (int step = 0; step < 4; step++) begin
        load_until_hit({way_line[order[round][step]], 6'h00}, misses);
        if (misses != 0)
          `DC_ERROR(("replacement round %0d: way %0d missed", round, order[round][step]))
        tree[0] = !order[round][step][1];
        if (order[round][step][1]) tree[2] = !order[round][step][0];
        else tree[1] = !order[round][step][0];
      end
      victim = tree[0] ? (tree[2] ? 3 : 2) : (tree[1] ? 1 : 0);
      putms_before = putm_count;
      own(next_line);
      waited = 0;
      while (putm_count == putms_before && waited < 200) begin
        @(posedge clk);
        waited++;
      end
      if (putm_count != putms_before + 1 || last_putm_line != way_line[victim]) begin
        `DC_ERROR(
            ("replacement round %0d: PUTM of line %h, expected way %0d line %h", round, last_putm_line, victim, way_line[victim]))
      end
      victims_seen[victim] = 1'b1;
      way_line[victim] = next_line;
      next_line = next_line + 34'h100;
    end
    if (victims_seen != 4'b1111) `DC_ERROR(("replacement phase did not evict every way"))
  endtask

  // URGENT BACKGROUND ACCESS
  // Both pipes read one bank in every cycle. A lock read and a drain write to that bank of
  // another row must become urgent and replay the loads.
  task automatic urgent_phase();
    bit [LW-1:0] hot_line;
    bit [LW-1:0] cold_line;
    bit [39:0] pa;
    bit [1:0] status;
    bit [511:0] data;
    bit [511:0] new_data;
    int replays = 0;
    int misses;
    int started;
    int lock_cycles;
    int write_cycles;
    bit [LINE_BITS-1:0] current;
    hot_line  = 34'h0_0333_0011;
    cold_line = 34'h0_0333_0022;
    load_until_hit({hot_line, 6'h20}, misses);
    load_until_hit({cold_line, 6'h20}, misses);
    own(cold_line);
    pa = {hot_line, 6'h20};
    fork
      begin
        for (int step = 0; step < 80; step++) begin
          @(negedge clk);
          dc_ld_valid_s2 = (step >= 1 && step <= 76) ? 2'b11 : 2'b00;
          dc_ld_thread_s2 = 2'b00;
          dc_ld_pa_s2 = {pa, pa};
          dc_ld_xlat_s2 = 2'b11;
          dc_ld_valid_s1 = (step < 76) ? 2'b11 : 2'b00;
          dc_ld_index_s1 = {pa[11:3], pa[11:3]};
          if (step >= 3 && step <= 78) begin
            for (int pipe = 0; pipe < 2; pipe++) begin
              if (dc_ld_replay_s4[pipe] && dc_ld_reason_s4[pipe*3+:3] == LK_RPL_BANK) replays++;
            end
          end
        end
      end
      begin
        repeat (6) @(posedge clk);
        started = cycle;
        lock(4'd9, cold_line, 8'b0001_0000, status, data);
        lock_cycles = cycle - started;
        if (status != RSP_GRANT) `DC_ERROR(("urgent phase: lock answered %0d", status))
        current = expected_line(cold_line);
        if (data[256+:64] !== current[256+:64]) begin
          `DC_ERROR(("urgent phase: lock read data differs"))
        end
        new_data = data;
        new_data[256+:64] = 64'h0123_4567_89ab_cdef;
        started = cycle;
        write(4'd9, cold_line, 8'b0001_0000, new_data);
        write_cycles = cycle - started;
      end
    join
    if (replays == 0) `DC_ERROR(("urgent phase: no load replayed for an urgent bank request"))
    if (lock_cycles > 20 || write_cycles > 20) begin
      `DC_ERROR(("urgent phase: lock took %0d and write %0d cycles", lock_cycles, write_cycles))
    end
    load_until_hit({cold_line, 6'h20}, misses);
  endtask

  // FILL INTO A PINNED SET
  // Two LR holds and two drain locks pin every way of a set. The fill keeps its data and
  // sends no GRANTACK until a lock ends.
  task automatic pinned_phase();
    bit [LW-1:0] line[5];
    outcome_t outcome;
    bit [63:0] word;
    bit [3:0] mshr;
    bit [1:0] status;
    bit [511:0] data;
    int misses;
    int acks_before;
    for (int index = 0; index < 5; index++) line[index] = 34'h0_0555_0030 + (index << 8);
    for (int index = 0; index < 4; index++) load_until_hit({line[index], 6'h00}, misses);
    sb_dc_hold_line  = {line[1], line[0]};
    sb_dc_hold_valid = 2'b11;
    own(line[2]);
    own(line[3]);
    lock(4'd1, line[2], 8'h00, status, data);
    if (status != RSP_GRANT) `DC_ERROR(("pinned phase: lock of line 2 answered %0d", status))
    lock(4'd2, line[3], 8'h00, status, data);
    if (status != RSP_GRANT) `DC_ERROR(("pinned phase: lock of line 3 answered %0d", status))
    acks_before = grantack_count;
    load({line[4], 6'h00}, 1'b0, outcome, word, mshr);
    if (outcome != OUT_MISS) `DC_ERROR(("pinned phase: outcome %0d, expected a miss", outcome))
    repeat (80) @(posedge clk);
    if (grantack_count != acks_before)
      `DC_ERROR(("pinned phase: GRANTACK sent while every way was pinned"))
    write(4'd1, line[2], 8'h00, data);
    wait_fill(mshr);
    repeat (5) @(posedge clk);
    if (grantack_count != acks_before + 1)
      `DC_ERROR(("pinned phase: no GRANTACK after a way freed"))
    load_until_hit({line[4], 6'h08}, misses);
    if (misses != 0) `DC_ERROR(("pinned phase: the installed line missed"))
    load_until_hit({line[0], 6'h08}, misses);
    if (misses != 0) `DC_ERROR(("pinned phase: a held line was evicted"))
    write(4'd2, line[3], 8'h00, data);
    sb_dc_hold_valid = 2'b00;
  endtask

  // SC INSIDE ITS OWN LR HOLD
  // Thread 0's LR holds a line in M and a SNPINV of it waits. The SC of thread 0 is granted,
  // and the snoop is answered after its write with the new data. An SC of thread 1, a repeated
  // LR of thread 0 and an SC shown after the hold has ended leave the line to the snoop first.
  task automatic hold_line_ready(input bit [LW-1:0] line);
    int waited = 0;
    own(line);
    while (in_grant_window(line)) @(posedge clk);
    @(negedge clk);
    sb_dc_hold_line[0+:LW] = line;
    sb_dc_hold_valid = 2'b01;
    fork
      snoop(LK_SNP_INV, line, 1'b1);
    join_none
    do begin
      @(posedge clk);
      waited++;
    end while (!dc_sb_hold_snoop[0] && waited < 100);
    if (!dc_sb_hold_snoop[0]) `DC_ERROR(("hold phase: no hold flag for the snoop of line %h", line))
    if (snoop_answered) `DC_ERROR(("hold phase: snoop of line %h answered during the hold", line))
  endtask

  // The write of a granted SC, after which the waiting snoop must give the new data.
  task automatic sc_write(input bit [3:0] entry, input bit [LW-1:0] line, input bit [511:0] data);
    bit [511:0] new_data = data;
    new_data[0+:64] = {line[31:0], 32'h5c00_0000 | entry};
    write(entry, line, 8'h01, new_data);
    if (snoop_answered)
      `DC_ERROR(("hold phase: snoop of line %h answered before the SC's write", line))
  endtask

  task automatic hold_sc_phase();
    bit [LW-1:0] line;
    bit [1:0] status;
    bit [511:0] data;
    bit [511:0] current;
    bit answered_in_hold;
    int granted = 0;
    int refused = 0;

    // the sibling's SC and a repeated LR first, then the SC of the holding thread
    line = 34'h0_0666_0010;
    hold_line_ready(line);
    lock(4'd12, line, 8'h01, status, data, 1'b1, 1'b1);
    if (status != RSP_LEAVING)
      `DC_ERROR(("hold phase: SC of thread 1 to the line held by thread 0 answered %0d", status))
    if (status == RSP_GRANT) write(4'd12, line, 8'h00, data);
    lock(4'd10, line, 8'h01, status, data, 1'b0, 1'b0);
    if (status != RSP_LEAVING)
      `DC_ERROR(("hold phase: repeated LR of the holding thread answered %0d", status))
    if (status == RSP_GRANT) write(4'd10, line, 8'h00, data);
    current = expected_line(line);
    lock(4'd11, line, 8'h01, status, data, 1'b0, 1'b1);
    if (status != RSP_GRANT)
      `DC_ERROR(("hold phase: SC of the holding thread answered %0d while a snoop waits", status))
    if (status == RSP_GRANT && data[63:0] !== current[63:0])
      `DC_ERROR(("hold phase: SC lock data of line %h differs", line))
    @(negedge clk);
    sb_dc_hold_valid = 2'b00;
    if (status == RSP_GRANT) sc_write(4'd11, line, data);
    wait fork;

    // The hold ends k cycles after the SC is taken. For k < 0 it ends as the SC is shown,
    // 0 to 3 cycles after the snoop first waited, so that some of these SCs are looked up
    // before the snoop again. An SC whose answer comes inside the hold must be granted, one
    // shown after the hold must not.
    for (int offset = -4; offset <= 12; offset++) begin
      line = 34'h0_0666_0030 + offset;
      hold_line_ready(line);
      answered_in_hold = 1'b0;
      current = expected_line(line);
      if (offset < 0) repeat (-offset - 1) @(posedge clk);
      fork
        lock(4'd13, line, 8'h01, status, data, 1'b0, 1'b1);
        begin
          if (offset >= 0) begin
            @(posedge clk iff (sb_dc_lock_valid && dc_sb_lock_ready));
            for (int cycle = 0; cycle < offset && !dc_sb_lock_rsp_valid; cycle++) @(posedge clk);
            answered_in_hold = dc_sb_lock_rsp_valid;
          end
          @(negedge clk);
          sb_dc_hold_valid = 2'b00;
        end
      join
      if (offset < 0 && status == RSP_GRANT)
        `DC_ERROR(("hold phase: SC shown after the hold ended was granted while a snoop waits"))
      if (answered_in_hold && status != RSP_GRANT)
        `DC_ERROR(("hold phase: SC answered %0d inside the hold (offset %0d)", status, offset))
      if (status == RSP_GRANT) begin
        granted++;
        if (data[63:0] !== current[63:0])
          `DC_ERROR(("hold phase: SC lock data of line %h differs", line))
        sc_write(4'd13, line, data);
        wait fork;
      end else begin
        if (status == RSP_LEAVING) refused++;
        else if (status != RSP_NOTOWN) `DC_ERROR(("hold phase: SC answered %0d", status))
        wait fork;
        lock(4'd13, line, 8'h01, status, data, 1'b0, 1'b1);
        if (status != RSP_NOTOWN)
          `DC_ERROR(("hold phase: SC after the snoop answered %0d, expected NOTOWN", status))
      end
    end
    $display("hold phase: %0d SCs granted in the hold, %0d answered LEAVING", granted, refused);
  endtask

  // RESET IN TRAFFIC
  // Misses and a drain are in flight when reset comes. The L2 forgets this L1, dirty data is
  // lost, and a load arrives in the first cycle after reset.
  task automatic reset_phase();
    outcome_t outcome;
    bit [63:0] data;
    bit [3:0] mshr;
    int misses;
    fork
      begin
        for (int index = 0; index < 6; index++) begin
          load_on(0, {34'h0_0def_0000 + index, 6'h00}, 1'b0, 1'b1, outcome, data, mshr);
        end
      end
      begin
        repeat (9) @(posedge clk);
        @(negedge clk);
        snp_valid  = 1'b1;
        snp_opcode = LK_SNP_INV;
        snp_line   = pool[0];
        do @(posedge clk); while (!snp_ready);
        @(negedge clk);
        snp_valid = 1'b0;
      end
    join
    @(negedge clk);
    rst_n = 1'b0;
    snp_valid = 1'b0;
    responses.delete();
    grant_window.delete();
    l1_dir.delete();
    for (int id = 0; id < 16; id++) begin
      open_valid[id] = 1'b0;
      awaiting_ack[id] = 1'b0;
      putm_half[id] = 1'b0;
    end
    foreach (expect_mem[line]) expect_mem[line] = mem_line(line);
    wake_waits.delete();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    load_on(1, {pool[3], 6'h10}, 1'b0, 1'b1, outcome, data, mshr);
    if (outcome != OUT_MISS)
      `DC_ERROR(("load in the first cycle after reset: outcome %0d", outcome))
    if (!snp_ready || !dc_sb_lock_ready || !dc_sb_wr_ready || dc_sb_own_ready != 2'b11) begin
      `DC_ERROR(("a ready is low after reset"))
    end
    wait_fill(mshr);
    load_until_hit({pool[3], 6'h10}, misses);
    load_until_hit({34'h0_0def_0002, 6'h00}, misses);
    if (misses != 1) `DC_ERROR(("line loaded before reset was still present after it"))
  endtask

  // WATCHDOG
  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "watchdog: test did not finish");
  end

  // TEST
  bit [LW-1:0] line_a;
  bit [1:0] status;
  bit [511:0] lock_data;
  int upgrades_before;
  outcome_t outcome;
  bit [63:0] word;
  bit [3:0] mshr;
  bit [LW-1:0] line_b;
  int misses;
  int putm_before;

  initial begin
    for (int id = 0; id < 16; id++) last_fill[id] = -1;
    dc_ld_valid_s1 = '0;
    dc_ld_index_s1 = '0;
    dc_ld_valid_s2 = '0;
    dc_ld_thread_s2 = '0;
    dc_ld_pa_s2 = '0;
    dc_ld_xlat_s2 = '0;
    thread_active = 2'b01;
    sb_dc_lock_valid = 1'b0;
    sb_dc_lock_entry = '0;
    sb_dc_lock_thread = 1'b0;
    sb_dc_lock_sc = 1'b0;
    sb_dc_lock_line = '0;
    sb_dc_lock_rd_banks = '0;
    sb_dc_wr_valid = 1'b0;
    sb_dc_wr_entry = '0;
    sb_dc_wr_thread = 1'b0;
    sb_dc_wr_line = '0;
    sb_dc_wr_banks = '0;
    sb_dc_wr_mask = '0;
    sb_dc_wr_data = '0;
    sb_own_valid = 1'b0;
    sb_own_thread = 1'b0;
    sb_own_line = '0;
    sb_dc_hold_valid = '0;
    sb_dc_hold_line = '0;
    dis_lev_ready = 1'b1;
    l2_req_ready = 1'b1;
    l2_rsp_valid = 1'b0;
    l2_rsp_opcode = '0;
    l2_rsp_id = '0;
    l2_rsp_grant = '0;
    l2_rsp_beat = '0;
    l2_rsp_data = '0;
    snp_valid = 1'b0;
    snp_opcode = 1'b0;
    snp_line = '0;
    snp_rsp_ready = 1'b1;

    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    repeat (3) @(posedge clk);
    if (!snp_ready || !dc_sb_lock_ready || !dc_sb_wr_ready || dc_sb_own_ready != 2'b11) begin
      `DC_ERROR(("a ready is low after reset"))
    end

    // miss, fill and hit
    line_a = 34'h0_1234_5604;
    load_until_hit({line_a, 6'h18}, misses);
    if (misses != 1) `DC_ERROR(("first load of line A: %0d misses, expected 1", misses))
    load_until_hit({line_a, 6'h08}, misses);
    if (misses != 0) `DC_ERROR(("second load of line A missed"))
    if (grantack_count != 1) `DC_ERROR(("GRANTACK count %0d after one fill", grantack_count))

    // store into the E line, then read the new word back
    store_line(line_a, 4'd3);
    load_until_hit({line_a, 6'h08}, misses);
    if (misses != 0) `DC_ERROR(("load after the write missed"))
    load_until_hit({line_a, 6'h28}, misses);

    // dirty eviction: four more lines of the same set push line A out
    putm_before = putm_count;
    for (int other = 1; other <= 4; other++) begin
      line_b = line_a + (other << 8);
      load_until_hit({line_b, 6'h00}, misses);
      if (misses != 1) `DC_ERROR(("line %h: %0d misses, expected 1", line_b, misses))
    end
    repeat (40) @(posedge clk);
    if (putm_count != putm_before + 1)
      `DC_ERROR(("%0d PUTM after the set overflowed, expected 1", putm_count - putm_before))
    if (l2_mem[line_a] !== expected_line(line_a))
      `DC_ERROR(("PUTM data of line A differs from the stores"))
    load_until_hit({line_a, 6'h08}, misses);
    if (misses != 1) `DC_ERROR(("line A after eviction: %0d misses, expected 1", misses))

    // snoops: a dirty line, a clean line, an absent line
    store_line(line_a, 4'd5);
    snoop(LK_SNP_SHARED, line_a, 1'b1);
    load_until_hit({line_a, 6'h28}, misses);
    if (misses != 0) `DC_ERROR(("line A missed after SNPSHARED"))
    snoop(LK_SNP_INV, line_a, 1'b0);
    snoop(LK_SNP_INV, 34'h0_0bad_0000, 1'b0);
    load_until_hit({line_a, 6'h28}, misses);
    if (misses != 1)
      `DC_ERROR(
          ("line A after SNPINV: %0d misses, expected 1", misses))    // two pipes: one row of a bank serves both, another row of the bank replays pipe 1
    pair_loads({line_a, 6'h28}, {line_a, 6'h28}, 1'b1);
    load_until_hit({line_a + 34'h100, 6'h28}, misses);
    pair_loads({line_a, 6'h28}, {line_a + 34'h100, 6'h28}, 1'b1);
    load_until_hit({line_a + 34'h1, 6'h28}, misses);
    pair_loads({line_a, 6'h28}, {line_a + 34'h1, 6'h28}, 1'b0);

    // lock of a line in S gets NOTOWN, ownership upgrades it
    grant_for_gets = LK_MESI_S;
    line_b = 34'h0_0777_0010;
    load_until_hit({line_b, 6'h10}, misses);
    lock(4'd7, line_b, 8'h00, status, lock_data);
    if (status != RSP_NOTOWN) `DC_ERROR(("lock of an S line answered %0d", status))
    upgrades_before = upgrade_count;
    store_line(line_b, 4'd7);
    if (upgrade_count != upgrades_before + 1) begin
      `DC_ERROR(("ownership of an S line sent %0d UPGRADE", upgrade_count - upgrades_before))
    end
    load_until_hit({line_b, 6'h08}, misses);
    if (misses != 0) `DC_ERROR(("line B missed after its upgrade"))
    grant_for_gets = LK_MESI_E;

    // ownership of an absent line sends GETM and installs M
    store_line(34'h0_0777_0020, 4'd8);
    load_until_hit({34'h0_0777_0020, 6'h28}, misses);

    // an LR hold keeps a snoop of the held line waiting, and a second snoop of an absent line
    // is taken and looked up behind it, but answered after it
    sb_dc_hold_valid = 2'b10;
    sb_dc_hold_line  = {34'h0_0777_0020, 34'h0};
    fork
      snoop(LK_SNP_INV, 34'h0_0777_0020, 1'b1);
      begin
        bit second_event = 1'b0;
        int answers = 0;
        int waited = 0;
        repeat (10) @(posedge clk);
        @(negedge clk);
        snp_valid  = 1'b1;
        snp_opcode = LK_SNP_SHARED;
        snp_line   = 34'h0_0777_0030;
        @(posedge clk);
        if (!snp_ready) `DC_ERROR(("second snoop not taken while the first waits for the LR hold"))
        @(negedge clk);
        snp_valid = 1'b0;
        repeat (20) begin
          @(posedge clk);
          if (dc_sb_lev_valid && dc_sb_lev_line == 34'h0_0777_0030 && !dc_sb_lev_inv)
            second_event = 1'b1;
        end
        if (!second_event) `DC_ERROR(("no line event for the second snoop during the LR hold"))
        if (!dc_sb_hold_snoop[1]) `DC_ERROR(("no hold flag while a snoop waits for the held line"))
        if (snoop_answered) `DC_ERROR(("snoop answered during the LR hold"))
        sb_dc_hold_valid = 2'b00;
        while (answers < 3 && waited < 500) begin
          @(posedge clk);
          waited++;
          if (snp_rsp_valid && snp_rsp_ready && snp_rsp_opcode != LK_SNPRSP_GRANTACK) begin
            if (snp_rsp_opcode != (answers < 2 ? LK_SNPRSP_ACKDATA : LK_SNPRSP_ACK))
              `DC_ERROR(("answer %0d of the two snoops: opcode %0d", answers, snp_rsp_opcode))
            answers++;
          end
        end
        if (answers < 3) `DC_ERROR(("%0d answers to the two snoops", answers))
      end
    join

    // MSHR quota: with both threads active, the seventh miss of thread 0 replays
    thread_active = 2'b11;
    l2_latency = 200;
    for (int other = 0; other < 7; other++) begin
      load({34'h0_0999_0000 + other, 6'h00}, 1'b0, outcome, word, mshr);
      if (other < 6 && outcome != OUT_MISS)
        `DC_ERROR(("miss %0d under the quota: outcome %0d", other, outcome))
      if (other == 6 && outcome != OUT_MSHR)
        `DC_ERROR(("miss over the quota: outcome %0d", outcome))
    end
    if (dc_mshr_count[3:0] != 6)
      `DC_ERROR(("thread 0 holds %0d MSHRs, expected 6", dc_mshr_count[3:0]))
    l2_latency = L2_DEFAULT_LATENCY;
    repeat (260) @(posedge clk);

    plru_phase();
    urgent_phase();
    pinned_phase();
    hold_sc_phase();
    random_phase();
    reset_phase();

    repeat (20) @(posedge clk);
    check_wakes();
    if (dc_mshr_count != 0) `DC_ERROR(("MSHRs still held at the end"))
    if (error_count == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", error_count);
    $finish;
  end

endmodule
