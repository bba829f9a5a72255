// Transaction-level reference model of read centering

package coc_tlm_pkg;
  import coc_pkg::*;
  import coc_tb_pkg::*;

  class read_snapshot;
    bit is_read;
    int unsigned rank;
    int code[];
  endclass

  class rd_center_model;
    int unsigned num_subch;
    int unsigned num_ranks;
    int unsigned num_bits;
    int unsigned num_codes;

    // sweep step as programmed in the table
    logic [15:0] pattern;
    int unsigned threshold;
    int unsigned bursts;
    int unsigned hyst;

    // read DQ code at the PHY per subchannel, rank and DQ, as seen on the delay port
    int rd_dq_code[];
    bit fresh[];
    int last_write[];

    // per code, error sum and burst count of its latest measurement
    int unsigned error_sum[];
    int unsigned burst_count[];

    read_snapshot in_flight[MaxSubch][$];
    int unsigned stray_bursts;

    function new(int unsigned subchs, int unsigned ranks, int unsigned nibbles,
                 int unsigned codes);
      num_subch = subchs;
      num_ranks = ranks;
      num_bits = nibbles * BitsPerNibble;
      num_codes = codes;
      rd_dq_code = new[subchs * ranks * num_bits];
      fresh = new[subchs * ranks * num_bits];
      last_write = new[subchs * ranks * num_bits];
      error_sum = new[subchs * ranks * num_bits * codes];
      burst_count = new[subchs * ranks * num_bits * codes];
      foreach (rd_dq_code[i]) begin
        rd_dq_code[i] = -1;
        fresh[i] = 1'b0;
        last_write[i] = -1;
      end
      stray_bursts = 0;
      set_sweep(16'h0000, 0, 1, 1);
    endfunction

    function int unsigned lane(int unsigned subch, int unsigned rank, int unsigned dq);
      return (subch * num_ranks + rank) * num_bits + dq;
    endfunction

    function void set_sweep(logic [15:0] sweep_pattern, int unsigned sweep_threshold,
                            int unsigned sweep_bursts, int unsigned sweep_hyst);
      pattern = sweep_pattern;
      threshold = sweep_threshold;
      bursts = sweep_bursts;
      hyst = sweep_hyst;
    endfunction

    function void job_begin(int unsigned subch);
      for (int r = 0; r < num_ranks; r++) begin
        for (int d = 0; d < num_bits; d++) begin
          last_write[lane(subch, r, d)] = -1;
          for (int c = 0; c < num_codes; c++) begin
            error_sum[lane(subch, r, d) * num_codes + c] = 0;
            burst_count[lane(subch, r, d) * num_codes + c] = 0;
          end
        end
      end
    endfunction

    function int get_last_write(int unsigned subch, int unsigned rank, int unsigned dq);
      return last_write[lane(subch, rank, dq)];
    endfunction

    function void on_write(dly_write_t write);
      int unsigned index;
      if (write.field != DLY_RD_DQ || write.subch >= num_subch || write.rank >= num_ranks ||
          write.nibble >= num_bits / BitsPerNibble)
        return;
      index = lane(write.subch, write.rank, write.nibble * BitsPerNibble + write.bit_sel);
      rd_dq_code[index] = int'(write.code) % num_codes;
      fresh[index] = 1'b1;
      last_write[index] = int'(write.code);
    endfunction

    // The first read after a write starts a new measurement of that code
    function void on_command(cmd_t cmd);
      read_snapshot snap;
      if (cmd.subch >= num_subch || cmd.rank >= num_ranks) return;
      if (cmd.kind != CMD_RD && cmd.kind != CMD_MRR) return;
      snap = new();
      snap.is_read = cmd.kind == CMD_RD;
      snap.rank = cmd.rank;
      snap.code = new[num_bits];
      for (int d = 0; d < num_bits; d++) begin
        int unsigned index;
        int code;
        index = lane(cmd.subch, cmd.rank, d);
        code = rd_dq_code[index];
        snap.code[d] = code;
        if (snap.is_read && code >= 0 && fresh[index]) begin
          fresh[index] = 1'b0;
          error_sum[index * num_codes + code] = 0;
          burst_count[index * num_codes + code] = 0;
        end
      end
      in_flight[cmd.subch].push_back(snap);
    endfunction

    // Compare of one returned burst against the fixed pattern
    function void on_burst(int unsigned subch, burst_t data);
      read_snapshot snap;
      if (in_flight[subch].size() == 0) begin
        stray_bursts++;
        return;
      end
      snap = in_flight[subch].pop_front();
      if (!snap.is_read) return;
      for (int d = 0; d < num_bits; d++) begin
        int unsigned slot;
        int unsigned errors;
        if (snap.code[d] >= 0) begin
          slot = lane(subch, snap.rank, d) * num_codes + snap.code[d];
          if (burst_count[slot] < bursts) begin
            errors = 0;
            for (int b = 0; b < BeatsPerBurst; b++)
              if (data[b * num_bits + d] != (pattern[b] ^ 1'(d % 2))) errors++;
            error_sum[slot] += errors;
            burst_count[slot]++;
          end
        end
      end
    endfunction

    // Reads cut by a reset return their data while the block ignores it
    function void drop_in_flight();
      foreach (in_flight[s]) in_flight[s].delete();
    endfunction

    // Centre of one bit, or the reason it cannot be predicted
    function eye_t predict(int unsigned subch, int unsigned rank, int unsigned dq,
                           output string issue);
      bit pass[];
      int unsigned base;
      issue = "";
      pass = new[num_codes];
      base = lane(subch, rank, dq) * num_codes;
      for (int c = 0; c < num_codes; c++) begin
        if (burst_count[base + c] < bursts && issue == "")
          issue = $sformatf("code %0d measured with %0d of %0d bursts", c,
                            burst_count[base + c], bursts);
        pass[c] = error_sum[base + c] <= threshold;
      end
      return eye_rule(pass, int'(hyst));
    endfunction

    function string pass_string(int unsigned subch, int unsigned rank, int unsigned dq);
      string text;
      int unsigned base;
      text = "";
      base = lane(subch, rank, dq) * num_codes;
      for (int c = 0; c < num_codes; c++) begin
        if (burst_count[base + c] < bursts) text = {text, "?"};
        else text = {text, (error_sum[base + c] <= threshold) ? "1" : "."};
      end
      return text;
    endfunction
  endclass

  rd_center_model tlm_model;

  // The fence flag may follow the cause by a register stage or two. This is our
  // assumption, since the specification gives the cycle of the fence but not of the flag.
  localparam int unsigned FenceFlagLatency = 2;

  // The specification's bound from a missed acknowledge change to the fence
  localparam int unsigned FenceBound = 2048;

  // Event that starts the clock of a predicted fence
  typedef enum int {
    REF_MSTR_RISE,
    REF_MSTR_FALL,
    REF_UPD_FALL,
    REF_MSTR_ACK_DROP,
    REF_UPD_ACK_RISE,
    REF_MSTR_ACK_FALL
  } fence_ref_e;

  // Predicted fences: which subchannel, which cause, and the latest cycle of the flag
  class fence_model;
    int unsigned num_subch;
    bit armed[MaxSubch];
    fence_ref_e reference[MaxSubch];
    err_cause_e cause[MaxSubch];
    int unsigned allowance[MaxSubch];
    longint ref_cycle[MaxSubch];
    longint deadline[MaxSubch];
    longint fence_cycle[MaxSubch];
    bit fenced_q[MaxSubch];
    bit mstr_req_q[MaxSubch];
    bit mstr_ack_q[MaxSubch];
    bit upd_req_q[MaxSubch];
    bit upd_ack_q[MaxSubch];
    string error;

    function new(int unsigned subchs);
      num_subch = subchs;
      clear();
    endfunction

    function void clear();
      for (int s = 0; s < MaxSubch; s++) begin
        armed[s] = 1'b0;
        ref_cycle[s] = -1;
        deadline[s] = -1;
        fence_cycle[s] = -1;
        fenced_q[s] = 1'b0;
        mstr_req_q[s] = 1'b0;
        mstr_ack_q[s] = 1'b0;
        upd_req_q[s] = 1'b0;
        upd_ack_q[s] = 1'b0;
      end
      error = "";
    endfunction

    // The fence must follow the next reference event within the allowance
    function void predict(int unsigned subch, err_cause_e fence_cause, fence_ref_e ref_event,
                          int unsigned ref_allowance);
      armed[subch] = 1'b1;
      cause[subch] = fence_cause;
      reference[subch] = ref_event;
      allowance[subch] = ref_allowance;
      ref_cycle[subch] = -1;
      deadline[subch] = -1;
      fence_cycle[subch] = -1;
    endfunction

    function void complain(string what);
      if (error == "") error = what;
    endfunction

    function longint latency(int unsigned subch);
      return (fence_cycle[subch] < 0 || ref_cycle[subch] < 0) ? -1 :
             fence_cycle[subch] - ref_cycle[subch];
    endfunction

    function void sample(longint cycle, logic [MaxSubch-1:0] mstr_req,
                         logic [MaxSubch-1:0] mstr_ack, logic [MaxSubch-1:0] upd_req,
                         logic [MaxSubch-1:0] upd_ack, logic [MaxSubch-1:0] fenced);
      for (int s = 0; s < num_subch; s++) begin
        // a sequencer fence follows the end of whichever window found the fault, so every
        // acknowledge fall restarts its clock and only the latency is checked
        if (armed[s] && reference[s] == REF_MSTR_ACK_FALL && !mstr_ack[s] && mstr_ack_q[s])
          ref_cycle[s] = cycle;
        if (armed[s] && ref_cycle[s] < 0) begin
          bit seen;
          case (reference[s])
            REF_MSTR_RISE: seen = mstr_req[s] && !mstr_req_q[s];
            REF_MSTR_FALL: seen = !mstr_req[s] && mstr_req_q[s];
            REF_UPD_FALL: seen = !upd_req[s] && upd_req_q[s];
            REF_MSTR_ACK_DROP: seen = !mstr_ack[s] && mstr_ack_q[s] && mstr_req[s];
            REF_UPD_ACK_RISE: seen = upd_ack[s] && !upd_ack_q[s];
            REF_MSTR_ACK_FALL: seen = 1'b0;
            default: seen = 1'b0;
          endcase
          if (seen) begin
            ref_cycle[s] = cycle;
            deadline[s] = cycle + allowance[s] + FenceFlagLatency;
          end
        end

        if (fenced[s] && !fenced_q[s]) begin
          if (!armed[s])
            complain($sformatf("subch %0d fenced at cycle %0d with no fence predicted", s, cycle));
          else if (ref_cycle[s] < 0)
            complain($sformatf("subch %0d fenced at cycle %0d before its cause (%s)", s, cycle,
                               reference[s].name()));
          else fence_cycle[s] = cycle;
          armed[s] = 1'b0;
        end

        if (armed[s] && deadline[s] >= 0 && cycle > deadline[s])
          complain($sformatf("subch %0d not fenced by cycle %0d (%s at cycle %0d, allowance %0d)",
                             s, deadline[s], reference[s].name(), ref_cycle[s], allowance[s]));

        fenced_q[s] = fenced[s];
        mstr_req_q[s] = mstr_req[s];
        mstr_ack_q[s] = mstr_ack[s];
        upd_req_q[s] = upd_req[s];
        upd_ack_q[s] = upd_ack[s];
      end
    endfunction
  endclass

  // One delay write as seen at the port
  typedef struct {
    longint cycle;
    int unsigned rank;
    int unsigned nibble;
    int unsigned bit_sel;
    dly_field_e field;
    int unsigned code;
    bit tracking;
  } port_write_t;

  // What a run leaves on each subchannel, kept to compare a faulty run with a clean one
  class run_record;
    port_write_t writes[MaxSubch][$];
    int unsigned tracking_writes[MaxSubch];
    int unsigned update_count[MaxSubch];
    int unsigned refusal_count[MaxSubch];
    logic [31:0] status_before[MaxSubch];
    logic [31:0] status_after[MaxSubch];
    int unsigned final_code[MaxSubch][MaxRanks][MaxNibbles];
    longint start_cycle;

    function new();
      for (int s = 0; s < MaxSubch; s++) begin
        tracking_writes[s] = 0;
        update_count[s] = 0;
        refusal_count[s] = 0;
      end
    endfunction

    function void add(int unsigned subch, port_write_t write);
      writes[subch].push_back(write);
      if (write.tracking) tracking_writes[subch]++;
    endfunction

    // Codes, queues and update counts of one subchannel against a clean run
    function string compare(run_record clean, int unsigned subch, int unsigned ranks,
                            int unsigned nibbles);
      int unsigned common;
      if (tracking_writes[subch] * 100 <= clean.tracking_writes[subch] * 99 &&
          clean.tracking_writes[subch] != 0)
        return $sformatf("subch %0d: %0d tracking writes against %0d in the clean run", subch,
                         tracking_writes[subch], clean.tracking_writes[subch]);
      if (clean.tracking_writes[subch] == 0)
        return $sformatf("subch %0d: no tracking writes in the clean run", subch);
      if (status_before[subch][13:8] != clean.status_before[subch][13:8] ||
          status_after[subch][13:8] != clean.status_after[subch][13:8] ||
          status_after[subch][13:8] != status_before[subch][13:8])
        return $sformatf("subch %0d: queue levels 0x%02h then 0x%02h, clean run 0x%02h then 0x%02h",
                         subch, status_before[subch][13:8], status_after[subch][13:8],
                         clean.status_before[subch][13:8], clean.status_after[subch][13:8]);
      // code sequence of every rank, nibble and field, so that a move landing one batch
      // later is not taken for a different code
      for (int r = 0; r < ranks; r++) begin
        for (int n = 0; n < nibbles; n++) begin
          int unsigned mine[$];
          int unsigned theirs[$];
          foreach (writes[subch][i])
            if (writes[subch][i].rank == r && writes[subch][i].nibble == n &&
                writes[subch][i].tracking)
              mine.push_back(writes[subch][i].code);
          foreach (clean.writes[subch][i])
            if (clean.writes[subch][i].rank == r && clean.writes[subch][i].nibble == n &&
                clean.writes[subch][i].tracking)
              theirs.push_back(clean.writes[subch][i].code);
          common = (mine.size() < theirs.size()) ? mine.size() : theirs.size();
          for (int i = 0; i < common; i++)
            if (mine[i] != theirs[i])
              return $sformatf("subch %0d rank %0d nibble %0d: move %0d wrote %0d, clean run %0d",
                               subch, r, n, i, mine[i], theirs[i]);
          if (int'(theirs.size()) - int'(mine.size()) > 1)
            return $sformatf("subch %0d rank %0d nibble %0d: %0d moves, clean run %0d", subch, r,
                             n, mine.size(), theirs.size());
        end
      end
      return "";
    endfunction
  endclass


  // Grants of the engine predicted from the Scheduling section's round robin, deficits,
  // budgets and eligibility. Settings and submits are taken from the APB writes that
  // complete without pslverr, job ends from the job-done interrupt, charges from the
  // DFI pins. Readings where the specification leaves a choice open:
  //  - A visit credits the quantum before the deficit is tested, so a new job (deficit 0)
  //    is granted at its first visit and a pass needs deficit plus quantum not positive.
  //  - The candidate may be chosen at any cycle between the previous grant and this
  //    one, so a subchannel whose eligibility or readiness changed in that time may be
  //    granted or passed over. Every other choice is exact.
  //  - Budget windows start at the release of reset, which the synchronizer delays by a
  //    few cycles. Each of BudgetPhases origins is kept, and a limit is checked against
  //    the largest one.
  //  - While a subchannel has no job its deficit stays 0, and a window is charged to the
  //    deficit only while the job it was opened for is in hand, so the release tail of a
  //    cleanup window or of a finished job is not taken from a job submitted meanwhile.
  //  - Readiness is an open PHY-update window (request and acknowledge high).
  //  - A grant that passes over a candidate unable to raise its request is counted as a
  //    substitute; the pointer moves past whoever is granted.
  localparam int unsigned BudgetPhases = 4;
  localparam int unsigned DeficitSwing = 80;

  class grant_model;
    int unsigned num_subch;
    bit active;
    bit trace;

    // with defer set, a disagreement is recorded and the run goes on
    bit defer;
    int unsigned limit_overruns;
    int unsigned deferred;
    string first_deferred;

    // settings as written at the APB
    bit engine_enable;
    int unsigned quantum_unit;
    int unsigned budget_window;
    int unsigned slice_min;
    int unsigned release_allow;
    bit page_enable[MaxSubch];
    int unsigned weight[MaxSubch];
    int unsigned budget[MaxSubch];
    int unsigned slice_max[MaxSubch];
    int unsigned ack_timeout[MaxSubch];
    int unsigned release_timeout[MaxSubch];
    bit irq_job_only[MaxSubch];

    // queues, deficits and budgets
    int unsigned outstanding[MaxSubch];
    longint deficit[MaxSubch];
    longint used[MaxSubch][BudgetPhases];
    longint used_window[MaxSubch][BudgetPhases];
    longint reset_release;

    // decision window since the previous grant: 0 seen low, 1 seen high
    bit [1:0] wait_seen[MaxSubch];
    bit [1:0] ready_seen[MaxSubch];
    int rr_last;
    int owner;
    bit first_grant;

    // slice under way
    longint rise_cycle[MaxSubch];
    longint limit_high[MaxSubch];
    bit req_q[MaxSubch];
    bit ack_q[MaxSubch];
    bit window_for_job[MaxSubch];
    bit irq_q[MaxSubch];
    bit fenced_q[MaxSubch];

    // APB write in flight
    bit apb_busy;

    // figures
    int unsigned grants;
    int unsigned exact;
    int unsigned open_choices;
    int unsigned substitutes;
    bit last_substitute;
    int unsigned limit_checks;
    longint worst_limit_margin;
    int unsigned slices_of[MaxSubch];
    string error;

    function new(int unsigned subchs);
      num_subch = subchs;
      trace = 1'b0;
      active = 1'b0;
      defer = 1'b0;
      reset_release = 0;
      engine_enable = 1'b0;
      quantum_unit = 256;
      budget_window = 65536;
      slice_min = 256;
      release_allow = 64;
      for (int s = 0; s < MaxSubch; s++) begin
        page_enable[s] = 1'b0;
        weight[s] = 4;
        budget[s] = 65536;
        slice_max[s] = 4096;
        ack_timeout[s] = 200;
        release_timeout[s] = 200;
        irq_job_only[s] = 1'b0;
        req_q[s] = 1'b0;
        ack_q[s] = 1'b0;
        window_for_job[s] = 1'b0;
        irq_q[s] = 1'b0;
        fenced_q[s] = 1'b0;
      end
      apb_busy = 1'b0;
      start();
    endfunction

    // Fresh state at a reset; the settings return to their reset values
    function void on_reset(longint cycle);
      engine_enable = 1'b0;
      quantum_unit = 256;
      budget_window = 65536;
      slice_min = 256;
      release_allow = 64;
      for (int s = 0; s < MaxSubch; s++) begin
        page_enable[s] = 1'b0;
        weight[s] = 4;
        budget[s] = 65536;
        slice_max[s] = 4096;
        ack_timeout[s] = 200;
        release_timeout[s] = 200;
        irq_job_only[s] = 1'b0;
      end
      reset_release = cycle;
      start();
    endfunction

    function void start();
      for (int s = 0; s < MaxSubch; s++) begin
        outstanding[s] = 0;
        deficit[s] = 0;
        rise_cycle[s] = -1;
        limit_high[s] = 0;
        slices_of[s] = 0;
        for (int p = 0; p < BudgetPhases; p++) begin
          used[s][p] = 0;
          used_window[s][p] = -1;
        end
        wait_seen[s] = 2'b00;
        ready_seen[s] = 2'b00;
      end
      rr_last = -1;
      owner = -1;
      first_grant = 1'b1;
      grants = 0;
      exact = 0;
      open_choices = 0;
      substitutes = 0;
      limit_checks = 0;
      limit_overruns = 0;
      deferred = 0;
      first_deferred = "";
      worst_limit_margin = 1 << 30;
      error = "";
    endfunction

    function void complain(string what);
      if (defer) begin
        deferred++;
        if (first_deferred == "") first_deferred = what;
      end else if (error == "") begin
        error = what;
      end
    endfunction

    function int unsigned clamp(int unsigned value, int unsigned limit);
      return (value > limit) ? limit : value;
    endfunction

    function longint quantum(int unsigned s);
      longint q;
      q = longint'(weight[s]) * quantum_unit;
      return (q > slice_max[s]) ? slice_max[s] : q;
    endfunction

    // one quantum plus the deficit swing of the page
    function longint deficit_cap(int unsigned s);
      return quantum(s) + slice_min + release_timeout[s] + DeficitSwing;
    endfunction

    function longint window_of(longint cycle, int unsigned phase);
      longint t;
      t = cycle - reset_release - phase;
      if (budget_window == 0 || t < 0) return -1;
      return t / budget_window;
    endfunction

    function longint budget_left(int unsigned s, int unsigned phase, longint cycle);
      longint spent;
      spent = (used_window[s][phase] == window_of(cycle, phase)) ? used[s][phase] : 0;
      return longint'(budget[s]) - spent;
    endfunction

    // Budget rule of eligibility: 0 fails at every origin, 1 holds at every one, 2 depends
    function int budget_state(int unsigned s, longint cycle);
      bit ok_seen;
      bit bad_seen;
      ok_seen = 1'b0;
      bad_seen = 1'b0;
      for (int p = 0; p < BudgetPhases; p++) begin
        if (budget_left(s, p, cycle) >= longint'(release_allow) + ack_timeout[s] + slice_min)
          ok_seen = 1'b1;
        else bad_seen = 1'b1;
      end
      return ok_seen && bad_seen ? 2 : int'(ok_seen);
    endfunction

    // Eligible apart from readiness
    function int waiting(int unsigned s, longint cycle, bit fenced);
      if (!engine_enable || !page_enable[s] || weight[s] == 0 || fenced || outstanding[s] == 0)
        return 0;
      return budget_state(s, cycle);
    endfunction

    function bit sure(bit [1:0] seen);
      return seen == 2'b10;
    endfunction

    function bit maybe(bit [1:0] seen);
      return seen[1];
    endfunction

    // APB writes that complete without an error
    function void on_apb(logic psel, logic penable, logic pwrite, logic [15:0] paddr,
                         logic [31:0] pwdata, logic [3:0] pstrb, logic pready, logic pslverr);
      int unsigned s;
      logic [7:0] offset;
      if (!(psel && penable && pready && pwrite) || pslverr || pstrb != 4'hF) return;
      if (paddr[15:8] == 8'h00) begin
        case (paddr[7:0])
          8'h08: engine_enable = pwdata[0];
          8'h10: quantum_unit = pwdata[11:0];
          8'h14: budget_window = pwdata[19:0];
          8'h18: slice_min = pwdata[11:0];
          8'h1C: release_allow = pwdata[9:0];
          default: ;
        endcase
        return;
      end
      if (paddr[15:12] != 4'h1 || paddr[11:8] >= num_subch) return;
      s = paddr[11:8];
      offset = paddr[7:0];
      case (offset)
        8'h00: page_enable[s] = pwdata[0];
        8'h04, 8'h08, 8'h0C: begin
          // a fenced page takes no submits
          if (!fenced_q[s]) outstanding[s]++;
        end
        8'h10: weight[s] = pwdata[7:0];
        8'h14: budget[s] = pwdata[19:0];
        8'h18: slice_max[s] = clamp(pwdata[12:0], SliceMaxCycles);
        8'h1C: begin
          ack_timeout[s] = clamp(pwdata[11:0], 2000);
          release_timeout[s] = clamp(pwdata[27:16], 2000);
          if (ack_timeout[s] == 0) ack_timeout[s] = 1;
          if (release_timeout[s] == 0) release_timeout[s] = 1;
        end
        8'h4C: irq_job_only[s] = pwdata[3:0] == 4'h2;
        default: ;
      endcase
    endfunction

    // First subchannel in round-robin order after `from` that can be chosen, with the
    // ones before it that might be; returns the set as a mask
    function logic [MaxSubch-1:0] scan(int from, bit need_ready, output bit found);
      logic [MaxSubch-1:0] mask;
      mask = '0;
      found = 1'b0;
      for (int k = 1; k <= num_subch; k++) begin
        int s;
        bit yes;
        bit may;
        s = (from + k) % num_subch;
        yes = sure(wait_seen[s]) && (!need_ready || sure(ready_seen[s]));
        may = maybe(wait_seen[s]) && (!need_ready || maybe(ready_seen[s]));
        if (yes) begin
          mask[s] = 1'b1;
          found = 1'b1;
          break;
        end
        if (may) mask[s] = 1'b1;
      end
      return mask;
    endfunction

    function void on_grant(int unsigned j, longint cycle);
      logic [MaxSubch-1:0] candidates;
      logic [MaxSubch-1:0] allowed;
      bit found;
      bit as_candidate;
      longint limit;
      longint budget_term;

      grants++;
      slices_of[j]++;
      if (!maybe(wait_seen[j]))
        complain($sformatf("cycle %0d: subch %0d granted while not eligible (job %0d, fenced %0d, enabled %0d/%0d, budget %0d)",
                           cycle, j, outstanding[j], fenced_q[j], engine_enable, page_enable[j],
                           budget_state(j, cycle)));

      // the first eligible subchannel at or after the pointer that can raise its request;
      // a candidate that cannot is passed over and loses its turn
      if (first_grant || rr_last < 0) begin
        allowed = MaxSubch'((1 << num_subch) - 1);
        candidates = allowed;
      end else begin
        allowed = scan(rr_last, 1'b1, found);
        candidates = scan(rr_last, 1'b0, found);
      end
      as_candidate = candidates[j] && !ready_seen[j][0];
      if (!allowed[j])
        complain($sformatf("cycle %0d: subch %0d granted, the model allows %b (pointer after %0d, old owner %0d)",
                           cycle, j, allowed, rr_last, owner));
      if ($countones(allowed) == 1) exact++;
      else open_choices++;
      if (!as_candidate) substitutes++;
      last_substitute = !as_candidate;
      rr_last = j;
      owner = j;
      first_grant = 1'b0;

      // credit, then the limit against every budget origin
      deficit[j] += quantum(j);
      if (deficit[j] > deficit_cap(j)) deficit[j] = deficit_cap(j);
      limit = 0;
      for (int p = 0; p < BudgetPhases; p++) begin
        longint term;
        term = budget_left(j, p, cycle) - release_allow;
        if (term > limit) limit = term;
      end
      budget_term = limit;
      limit = slice_max[j];
      if (deficit[j] < limit) limit = deficit[j];
      if (budget_term < limit) limit = budget_term;
      limit_high[j] = limit;
      if (trace)
        $display("grant model: cycle %0d grant %0d limit %0d deficit %0d allowed %b%s", cycle,
                 j, limit, deficit[j], allowed, as_candidate ? "" : " substitute");

      // a new decision window opens
      for (int s = 0; s < MaxSubch; s++) begin
        wait_seen[s] = 2'b00;
        ready_seen[s] = 2'b00;
      end
    endfunction

    function void sample(longint cycle, logic rst_n, logic [MaxSubch-1:0] mstr_req,
                         logic [MaxSubch-1:0] mstr_ack, logic [MaxSubch-1:0] upd_req,
                         logic [MaxSubch-1:0] upd_ack, logic [MaxSubch-1:0] fenced,
                         logic [MaxSubch-1:0] irq);
      if (!rst_n) begin
        on_reset(cycle + 1);
        return;
      end

      // job ends and fences
      for (int s = 0; s < num_subch; s++) begin
        if (irq_job_only[s] && irq[s] && !irq_q[s] && outstanding[s] > 0) begin
          outstanding[s]--;
          window_for_job[s] = 1'b0;
        end
        if (fenced[s] && !fenced_q[s]) begin
          outstanding[s] = 0;
          window_for_job[s] = 1'b0;
        end
        irq_q[s] = irq[s];
        fenced_q[s] = fenced[s];
      end

      // a rise is the grant of the cycle before, judged on what was seen up to then
      for (int s = 0; s < num_subch; s++) begin
        if (mstr_req[s] && !req_q[s]) window_for_job[s] = outstanding[s] > 0;
        if (active && mstr_req[s] && !req_q[s]) begin
          rise_cycle[s] = cycle;
          on_grant(s, cycle - 1);
        end
      end

      // charges to deficits and budget windows
      for (int s = 0; s < num_subch; s++) begin
        if (mstr_req[s] || mstr_ack[s]) begin
          if (outstanding[s] > 0 && window_for_job[s]) deficit[s]--;
          for (int p = 0; p < BudgetPhases; p++) begin
            longint w;
            w = window_of(cycle, p);
            if (w != used_window[s][p]) begin
              used_window[s][p] = w;
              used[s][p] = 0;
            end
            used[s][p]++;
          end
        end
        if (outstanding[s] == 0) deficit[s] = 0;

        // the request stays high at most the slice limit
        if (!mstr_req[s] && req_q[s] && active && rise_cycle[s] >= 0) begin
          longint margin;
          margin = limit_high[s] - (cycle - rise_cycle[s]);
          limit_checks++;
          if (margin < worst_limit_margin) worst_limit_margin = margin;
          if (margin < 0) begin
            limit_overruns++;
            complain($sformatf("cycle %0d: subch %0d request high %0d cycles from its rise at %0d, model limit %0d",
                               cycle, s, cycle - rise_cycle[s], rise_cycle[s], limit_high[s]));
          end
          rise_cycle[s] = -1;
        end
        req_q[s] = mstr_req[s];
        ack_q[s] = mstr_ack[s];
      end

      // eligibility and readiness seen in this decision window
      for (int s = 0; s < num_subch; s++) begin
        int state;
        bit ready;
        state = waiting(s, cycle, fenced[s]);
        if (state == 2) wait_seen[s] = 2'b11;
        else wait_seen[s][state] = 1'b1;
        ready = !(upd_req[s] && upd_ack[s]);
        ready_seen[s][ready] = 1'b1;
      end
    endfunction

    function void report(string what);
      $display("GRANT_MODEL %s grants=%0d exact=%0d open=%0d substitutes=%0d limit_checks=%0d worst_limit_margin=%0d limit_overruns=%0d disagreements=%0d",
               what, grants, exact, open_choices, substitutes, limit_checks,
               (limit_checks == 0) ? 0 : worst_limit_margin, limit_overruns, deferred);
      if (first_deferred != "") $display("GRANT_MODEL first disagreement: %s", first_deferred);
    endfunction
  endclass

endpackage

module coc_tlm
  import coc_pkg::*;
  import coc_tb_pkg::*;
  import coc_tlm_pkg::*;
#(
  parameter int unsigned NumSubch = 8,
  parameter int unsigned NumNibbles = 10,
  parameter int unsigned NumRanks = 2,
  parameter int unsigned CodeWidth = 7,
  localparam int unsigned NumBits = BitsPerNibble * NumNibbles,
  localparam int unsigned DataWidth = BeatsPerBurst * NumBits
) (
  input  logic clk_i,
  input  logic rst_ni,

  input  logic cmd_valid_i,
  input  logic cmd_ready_i,
  input  cmd_t cmd_i,

  input  logic dly_valid_i,
  input  logic dly_ready_i,
  input  dly_write_t dly_write_i,

  input  logic [NumSubch-1:0] rd_valid_i,
  input  logic [NumSubch-1:0][DataWidth-1:0] rd_data_i
);

  always @(posedge clk_i) begin
    if (!rst_ni && tlm_model != null) tlm_model.drop_in_flight();
    if (rst_ni && tlm_model != null) begin
      if (dly_valid_i && dly_ready_i) tlm_model.on_write(dly_write_i);
      if (cmd_valid_i && cmd_ready_i) tlm_model.on_command(cmd_i);
      for (int s = 0; s < NumSubch; s++)
        if (rd_valid_i[s]) tlm_model.on_burst(s, burst_t'(rd_data_i[s]));
    end
  end

endmodule
