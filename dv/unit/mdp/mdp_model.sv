package mdp_model_pkg;

  localparam int LANES = 4;
  localparam int SSIT_ENTRIES = 1024;
  localparam int ROW_ENTRIES = 8;
  localparam int ROWS = SSIT_ENTRIES / ROW_ENTRIES;
  localparam int LFST_ENTRIES = 64;
  localparam int FIFO_DEPTH = 4;

  localparam bit [2:0] K_LOAD = 0;
  localparam bit [2:0] K_STORE = 1;
  localparam bit [2:0] K_FENCE = 2;
  localparam bit [2:0] K_LR = 3;
  localparam bit [2:0] K_SC = 4;
  localparam bit [2:0] K_AMO = 5;

  function automatic bit at_or_after(bit [7:0] rob, bit [7:0] from);
    bit [7:0] distance = rob - from;
    return distance < 128;
  endfunction

  function automatic bit older(bit [7:0] a, bit [7:0] b);
    return a != b && at_or_after(b, a);
  endfunction

  function automatic bit [9:0] ssit_index(bit [47:0] pc);
    return pc[10:1] ^ pc[20:11] ^ pc[30:21] ^ pc[40:31];
  endfunction

  function automatic bit gets_store_complete(bit [2:0] kind);
    return kind == K_STORE || kind == K_LR || kind == K_SC || kind == K_AMO;
  endfunction

  typedef struct {
    bit valid;
    bit thread;
    bit [5:0] ssid;
  } ssit_t;

  typedef struct {
    bit valid;
    bit thread;
    bit [7:0] rob;
    int sq;
  } lfst_t;

  // One alloc lane as presented
  typedef struct {
    bit valid;
    bit thread;
    bit [2:0] kind;
    bit [7:0] rob;
    bit [47:0] pc;
    int sq;
  } lane_t;

  // Inputs of one cycle
  typedef struct {
    lane_t lane[LANES];
    bit [1:0] ready;
    bit stc_valid;
    bit stc_thread;
    int stc_sq;
    bit [1:0] kill_valid;
    bit [7:0] kill_rob[2];
    bit viol_valid;
    bit viol_thread;
    bit [47:0] viol_pc;
    bit viol_store;
    int viol_sq;
    bit enable;
    int clear_log2;
  } in_t;

  // An op in the prediction cycle
  typedef struct {
    bit load;
    bit store;
    bit thread;
    bit [7:0] rob;
    int sq;
    bit in_set;
    bit [5:0] ssid;
  } staged_t;

  typedef struct {
    bit thread;
    bit [9:0] load_index;
    bit [9:0] store_index;
  } request_t;

  typedef enum {
    T_IDLE,
    T_READ_STORE,
    T_WRITE_LOAD,
    T_WRITE_STORE
  } train_state_t;

  class mdp_model;
    int sq_entries;

    ssit_t ssit[SSIT_ENTRIES];
    lfst_t lfst[LFST_ENTRIES];
    bit [9:0] store_index[];
    staged_t staged[LANES];
    request_t fifo[$];

    train_state_t train_state;
    request_t request;
    ssit_t new_entry;
    bit [5:0] next_ssid;

    bit [30:0] cycle_count;
    bit sweep_active;
    bit sweep_pending;
    int sweep_row;
    bit blank;

    // Results of the last step()
    bit [LANES-1:0] pred_valid;
    int pred_sq[LANES];
    bit group_pred[LANES];
    int trainings;
    int new_sets;
    int merges;
    int sweeps;
    int dropped;

    function new(int sq_entries);
      this.sq_entries = sq_entries;
      store_index = new[sq_entries];
      reset();
    endfunction

    function void reset();
      foreach (ssit[i]) ssit[i] = '{default: 0};
      foreach (lfst[i]) lfst[i] = '{default: 0};
      foreach (staged[i]) staged[i] = '{default: 0};
      fifo.delete();
      train_state = T_IDLE;
      next_ssid = 0;
      cycle_count = 0;
      sweep_active = 1;
      sweep_pending = 0;
      sweep_row = 0;
      blank = 1;
    endfunction

    function bit in_set_of(ssit_t entry, bit thread);
      return entry.valid && entry.thread == thread;
    endfunction

    // One cycle: the outputs of the cycle from the state at its start, then the state at its end.
    function void step(in_t in);
      staged_t next_staged[LANES];
      bit start_idle = train_state == T_IDLE;
      bit start_hold = sweep_active || sweep_pending;
      int start_fifo = fifo.size();
      bit start_blank = blank;

      // PREDICTION
      for (int i = 0; i < LANES; i++) begin
        bit group = 0;
        int group_sq = 0;
        pred_valid[i] = 0;
        pred_sq[i] = 0;
        group_pred[i] = 0;
        if (!staged[i].load || !staged[i].in_set) continue;
        for (int j = 0; j < i; j++) begin
          if (staged[j].store && staged[j].in_set && staged[j].thread == staged[i].thread &&
              staged[j].ssid == staged[i].ssid) begin
            group = 1;
            group_sq = staged[j].sq;
          end
        end
        if (group) begin
          pred_valid[i] = in.enable;
          pred_sq[i] = group_sq;
          group_pred[i] = 1;
        end else begin
          lfst_t e = lfst[staged[i].ssid];
          if (e.valid && e.thread == staged[i].thread && older(e.rob, staged[i].rob)) begin
            pred_valid[i] = in.enable;
            pred_sq[i] = e.sq;
          end
        end
      end

      // SSIT WRITES OF THE CYCLE
      if (sweep_active) begin
        for (int k = 0; k < ROW_ENTRIES; k++) ssit[sweep_row*ROW_ENTRIES+k] = '{default: 0};
      end else if (train_state == T_WRITE_LOAD) begin
        ssit_t le = ssit[request.load_index];
        ssit_t se = ssit[request.store_index];
        bit lin = in_set_of(le, request.thread);
        bit sin = in_set_of(se, request.thread);
        bit [5:0] ssid;
        if (lin && sin) begin
          ssid = le.ssid < se.ssid ? le.ssid : se.ssid;
          if (le.ssid != se.ssid) merges++;
        end else if (lin) ssid = le.ssid;
        else if (sin) ssid = se.ssid;
        else begin
          ssid = next_ssid;
          next_ssid++;
          new_sets++;
        end
        new_entry = '{valid: 1, thread: request.thread, ssid: ssid};
        ssit[request.load_index] = new_entry;
        if (request.load_index[9:3] == request.store_index[9:3])
          ssit[request.store_index] = new_entry;
        trainings++;
      end else if (train_state == T_WRITE_STORE) begin
        ssit[request.store_index] = new_entry;
      end

      // LANE READS AND THE NEXT PREDICTION CYCLE
      for (int i = 0; i < LANES; i++) begin
        lane_t l = in.lane[i];
        ssit_t e = ssit[ssit_index(l.pc)];
        bit transfer = l.valid && in.ready[l.thread];
        bit killed = in.kill_valid[l.thread] && at_or_after(l.rob, in.kill_rob[l.thread]);
        next_staged[i].load = transfer && !killed && l.kind == K_LOAD;
        next_staged[i].store = transfer && !killed && gets_store_complete(l.kind);
        next_staged[i].thread = l.thread;
        next_staged[i].rob = l.rob;
        next_staged[i].sq = l.sq;
        next_staged[i].in_set = !start_blank && in_set_of(e, l.thread);
        next_staged[i].ssid = e.ssid;
      end

      // LFST
      for (int s = 0; s < LFST_ENTRIES; s++) begin
        if (!lfst[s].valid) continue;
        if (in.stc_valid && in.stc_sq == lfst[s].sq) lfst[s].valid = 0;
        if (in.kill_valid[lfst[s].thread] && at_or_after(lfst[s].rob, in.kill_rob[lfst[s].thread]))
          lfst[s].valid = 0;
      end
      for (int i = 0; i < LANES; i++) begin
        staged_t st = staged[i];
        if (st.store && st.in_set && !(in.kill_valid[st.thread] && at_or_after(
                st.rob, in.kill_rob[st.thread]
            )))
          lfst[st.ssid] = '{valid: 1, thread: st.thread, rob: st.rob, sq: st.sq};
      end
      staged = next_staged;

      // TRAINING REQUESTS
      if (in.viol_valid && in.viol_store) begin
        if (start_fifo < FIFO_DEPTH)
          fifo.push_back('{thread: in.viol_thread, load_index: ssit_index(in.viol_pc),
                         store_index: store_index[in.viol_sq]});
        else dropped++;
      end
      for (int i = 0; i < LANES; i++) begin
        lane_t l = in.lane[i];
        if (l.valid && in.ready[l.thread] && l.kind != K_LOAD) store_index[l.sq] = ssit_index(l.pc);
      end

      // TRAINER
      case (train_state)
        T_IDLE:
        if (start_fifo > 0 && !start_hold) begin
          request = fifo.pop_front();
          train_state = T_READ_STORE;
        end
        T_READ_STORE: train_state = T_WRITE_LOAD;
        T_WRITE_LOAD:
        train_state = request.load_index[9:3] == request.store_index[9:3] ? T_IDLE : T_WRITE_STORE;
        default: train_state = T_IDLE;
      endcase

      // SWEEP
      begin
        bit [30:0] mask = in.clear_log2 == 0 ? 0 : ((31'd1 << in.clear_log2) - 1);
        bit due = in.clear_log2 != 0 && (cycle_count & mask) == 0;
        bit was_active = sweep_active;
        bit was_pending = sweep_pending;
        if (was_active) begin
          if (sweep_row == ROWS - 1) begin
            sweep_active = 0;
            blank = 0;
            sweeps++;
          end
          sweep_row = (sweep_row + 1) % ROWS;
        end else if (was_pending && start_idle) begin
          sweep_active  = 1;
          sweep_pending = 0;
        end
        if (due && !was_active && !was_pending) sweep_pending = 1;
        cycle_count++;
      end
    endfunction

  endclass

endpackage
