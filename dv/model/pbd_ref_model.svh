// ============================================================================
// pbd_ref_model.svh : transaction-level model and scoreboard of one instance
// ============================================================================

class pbd_expect;
  int unsigned   index;
  pbd_desc_t     desc;
  code_par_t     par;
  pbd_reason_e   reason;
  bit            accepted;
  bit            epoch;
  pbd_settings_t set;
  pbd_slot_info  slot;
  bit            fetch_error;
endclass

// ----------------------------------------------------------------------------
// Coverage
// ----------------------------------------------------------------------------

class pbd_transition_cov;
  covergroup transitions with function sample(int unsigned index, int unsigned prev_mod, bit prev_bg2,
                                              int unsigned mod, bit bg2, int unsigned outcome);
    cp_instance: coverpoint index { bins inst[] = {[0:1]}; }
    cp_prev_mod: coverpoint prev_mod { bins mod[] = {[0:3]}; }
    cp_prev_bg:  coverpoint prev_bg2;
    cp_mod:      coverpoint mod { bins mod[] = {[0:3]}; }
    cp_bg:       coverpoint bg2;
    cp_outcome:  coverpoint outcome {
      bins good         = {OUT_GOOD};
      bins bad          = {OUT_BAD};
      bins not_detected = {OUT_NOT_DETECTED};
      bins rejected     = {OUT_REJECTED};
      bins dropped      = {OUT_DROPPED};
      bins flushed      = {OUT_FLUSHED};
    }
    modcod_transition: cross cp_instance, cp_prev_mod, cp_prev_bg, cp_mod, cp_bg, cp_outcome;
  endgroup

  function new();
    transitions = new();
  endfunction
endclass

// Cover points of the verification plan that the reports and fetches show
class pbd_plan_cov;
  covergroup reasons with function sample(int unsigned reason);
    cp_reason: coverpoint reason { bins reason[] = {[0:9]}; }
  endgroup

  covergroup decoded with function sample(int unsigned pre, bit pilots, int unsigned zc, bit bg2);
    cp_pre:    coverpoint pre { bins pre[] = {[0:3]}; }
    cp_pilots: coverpoint pilots;
    cp_zc:     coverpoint zc {
      bins zc[] = {2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16, 18, 20, 22, 24, 26, 28, 30, 32, 36, 40,
                   44, 48, 52, 56, 60, 64, 72, 80, 88, 96, 104, 112, 120, 128};
    }
    cp_bg:     coverpoint bg2;
    preamble:  cross cp_pre, cp_pilots;
    lifting:   cross cp_zc, cp_bg;
  endgroup

  covergroup pilot_layout with function sample(int unsigned region_mod);
    cp_layout: coverpoint region_mod { bins mod[] = {[0:63]}; }
  endgroup

  covergroup contention with function sample(int unsigned decision);
    cp_decision: coverpoint decision {
      bins empty     = {0};
      bins single    = {1};
      bins collision = {2};
    }
  endgroup

  covergroup superframe with function sample(int unsigned change);
    cp_change: coverpoint change {
      bins applied = {0};
      bins copied  = {1};
    }
  endgroup

  covergroup ecc with function sample(int unsigned flag);
    cp_flag: coverpoint flag {
      bins corrected     = {0};
      bins uncorrectable = {1};
    }
  endgroup

  covergroup counter with function sample(int unsigned event_kind);
    cp_event: coverpoint event_kind {
      bins wrap_in_slot = {0};
      bins gap_in_span  = {1};
    }
  endgroup

  function new();
    reasons      = new();
    decoded      = new();
    pilot_layout = new();
    contention   = new();
    superframe   = new();
    ecc          = new();
    counter      = new();
  endfunction

  function void on_report(pbd_report_t report, pbd_desc_t desc, bit accepted);
    int region;
    reasons.sample(report.reason);
    if (report.ecc_corrected) ecc.sample(0);
    if (report.ecc_uncorrectable) ecc.sample(1);
    if (report.reason == RSN_GAP) counter.sample(1);
    if (!accepted) return;
    if ((64'(desc.start) + 2 * 64'(desc.nsym)) >> CNT_W != 0) counter.sample(0);
    if (desc.contention) begin
      if (report.outcome == OUT_NOT_DETECTED) contention.sample(0);
      else if (report.outcome inside {OUT_GOOD, OUT_BAD}) contention.sample(report.collision ? 2 : 1);
    end
    if (!(report.outcome inside {OUT_GOOD, OUT_BAD})) return;
    decoded.sample(desc.pre, desc.pilots, report.zc, report.bg2);
    region = int'(desc.nsym) - 32 * (int'(desc.pre) + 1) - int'(UW_LEN);
    if (desc.pilots && region > 0) pilot_layout.sample(region % 64);
  endfunction
endclass

// ----------------------------------------------------------------------------
// Model and scoreboard
// ----------------------------------------------------------------------------

class pbd_ref_model;
  string             name;
  pbd_plan_file      plan;
  pbd_chan           chan;
  pbd_mem            mem;
  pbd_transition_cov cov;
  pbd_plan_cov       plan_cov;

  // register image and banks
  pbd_settings_t     shadow;
  pbd_settings_t     bank[2];
  pbd_settings_t     pending_set;
  bit                pending;
  int unsigned       pending_sf;
  bit                epoch;
  bit                sf_valid;
  int unsigned       current_sf;
  bit                enabled;
  int unsigned       pay_slot;

  // order rule
  bit                prev_end_valid;
  longint unsigned   prev_end;

  pbd_expect         expected[$];
  int unsigned       reports;
  int unsigned       outcome_count[8];
  int unsigned       write_errors;
  bit                in_reset;

  // Transition coverage state. The covergroups of all objects of a class
  // share their bins in Verilator, so the instance is a coverpoint.
  int unsigned       instance_index;
  bit                last_valid;
  int unsigned       last_mod;
  bit                last_bg2;

  // outcome and measurement checks
  bit                check_estimates = 1;
  int                good_min_esn0_q8 = 10 * 256;

  // Flags that a test causes on purpose, by user tag. A planted
  // uncorrectable error or a collision leaves the outcome to the decode.
  bit                ecc_corr_expected[int unsigned];
  bit                ecc_uncorr_expected[int unsigned];
  bit                collision_expected[int unsigned];

  // ecc_corrected is left open where functional reads may or may not meet
  // a planted error
  bit                ecc_corr_free[int unsigned];

  // Statistics counters since the last reset. A test that causes watchdog
  // expiries or plants ECC errors sets their entries, and the ECC entries
  // are minimums because a word read twice counts twice.
  int unsigned       tally[ALL_COUNTERS];

  function new(string name, pbd_plan_file plan, pbd_chan chan, pbd_mem mem);
    this.name = name;
    this.plan = plan;
    this.chan = chan;
    this.mem  = mem;
    cov       = new();
    plan_cov  = new();
    shadow    = default_settings();
    on_reset();
    in_reset  = 0;
  endfunction

  // Every context is lost with a reset, so nothing owed before it is expected
  function void on_reset();
    if (in_reset) return;
    in_reset       = 1;
    expected.delete();
    tally          = '{default: 0};
    pending        = 0;
    epoch          = 0;
    sf_valid       = 0;
    prev_end_valid = 0;
    enabled        = 0;
    pay_slot       = 0;
    last_valid     = 0;
    held_end.delete();
    bank[0]        = default_settings();
    bank[1]        = default_settings();
  endfunction

  function void note_write_error(longint unsigned addr);
    write_errors++;
    tally[CNT_AXI_ERROR]++;
  endfunction

  // ------------------------------------------------------------------------
  // Registers
  // ------------------------------------------------------------------------

  function void on_reg_write(logic [AXIL_ADDR_W-1:0] addr, logic [31:0] data, logic [1:0] resp);
    in_reset = 0;
    if (resp != AXI_RESP_OKAY) return;
    case (addr)
      REG_CTRL:          enabled = data[0];
      REG_PAY_SLOT:      pay_slot = data[1:0];
      REG_SH_MF_SEL:     shadow.mf_sel = data[1:0];
      REG_SH_COLL_RATIO: shadow.coll_ratio = data[15:0];
      REG_SH_UW_THR:     shadow.uw_thr = data[4:0];
      REG_SH_LOOP_GAIN: begin
        shadow.loop_kp = data[15:0];
        shadow.loop_ki = data[31:16];
      end
      REG_SH_APSK_RADII: begin
        shadow.apsk_r1 = data[15:0];
        shadow.apsk_r2 = data[31:16];
      end
      REG_SH_LLR_SCALE:  shadow.llr_scale = data[15:0];
      REG_SH_DEC_CTRL: begin
        shadow.early_stop = data[0];
        shadow.max_iter   = data[13:8];
      end
      REG_COMMIT: begin
        pending     = 1;
        pending_sf  = data[15:0];
        pending_set = shadow;
      end
      default: begin
        if (addr >= REG_SH_DET_THR && addr < REG_SH_DET_THR + 16) begin
          shadow.det_thr[(addr - REG_SH_DET_THR) / 4] = data[15:0];
        end
      end
    endcase
  endfunction

  // ------------------------------------------------------------------------
  // Descriptors
  // ------------------------------------------------------------------------

  function pbd_slot_info lookup(pbd_desc_t desc);
    foreach (plan.slots[n]) if (plan.slots[n].user_tag == desc.user_tag) return plan.slots[n];
    return null;
  endfunction

  function longint unsigned wrap48(longint unsigned value);
    return value & ((64'd1 << CNT_W) - 1);
  endfunction

  function void on_fetch(int unsigned index, pbd_desc_t desc, logic [1:0] resp);
    pbd_expect       exp;
    longint unsigned window;
    longint unsigned behind;
    longint unsigned written;

    in_reset    = 0;
    exp         = new();
    exp.index   = index;
    exp.desc    = desc;
    exp.par     = derive_code(desc, pay_slot);
    exp.slot    = lookup(desc);
    exp.reason  = RSN_NONE;
    exp.fetch_error = resp != AXI_RESP_OKAY;

    if (exp.fetch_error) exp.reason = RSN_FETCH;
    else if (!desc_parity_ok(desc)) exp.reason = RSN_PARITY;
    else begin
      // superframe change and bank copy
      if (!sf_valid || desc.superframe != 16'(current_sf)) begin
        if (pending && 16'(desc.superframe - 16'(pending_sf)) < 16'h8000) begin
          bank[!epoch] = pending_set;
          pending      = 0;
          plan_cov.superframe.sample(0);
        end else begin
          bank[!epoch] = bank[epoch];
          plan_cov.superframe.sample(1);
        end
        epoch      = !epoch;
        sf_valid   = 1;
        current_sf = desc.superframe;
      end

      written = chan.next_cnt();
      window  = wrap48(desc.start - SEARCH_HALF - MF_HALF);
      behind  = wrap48(written - window);
      if (prev_end_valid && wrap48(written - prev_end) > SBUF_DEPTH &&
          wrap48(written - prev_end) < (64'd1 << 47)) begin
        prev_end_valid = 0;
      end
      if (!exp.par.supported) exp.reason = RSN_UNSUPPORTED;
      else if (behind > SBUF_DEPTH - LATE_MARGIN && behind < (64'd1 << 47)) exp.reason = RSN_LATE;
      else if (prev_end_valid && wrap48(desc.start - prev_end) >= (64'd1 << 47)) exp.reason = RSN_OVERLAP;
      if (exp.reason == RSN_NONE) begin
        prev_end_valid = 1;
        prev_end       = wrap48(desc.start + 2 * desc.nsym);
      end
    end
    exp.accepted = exp.reason == RSN_NONE;
    exp.epoch    = epoch;
    exp.set      = bank[epoch];
    expected.push_back(exp);
  endfunction

  // ------------------------------------------------------------------------
  // Reports
  // ------------------------------------------------------------------------

  // Payload words of the next report owed, from the A of its descriptor
  function int unsigned payload_words();
    if (expected.size() == 0) return 0;
    return (expected[0].desc.a_bits + 63) / 64;
  endfunction

  function pbd_outcome_e outcome_of(pbd_reason_e reason);
    case (reason)
      RSN_PARITY, RSN_FETCH, RSN_UNSUPPORTED, RSN_LATE, RSN_OVERLAP: return OUT_REJECTED;
      RSN_GAP, RSN_OVERFLOW:                                         return OUT_DROPPED;
      RSN_FLUSH:                                                     return OUT_FLUSHED;
      RSN_NOT_DETECTED:                                              return OUT_NOT_DETECTED;
      default:                                                       return OUT_GOOD;
    endcase
  endfunction

  function void mismatch(pbd_expect exp, string field, longint expected_value, longint got);
    tb_error($sformatf("%s report %0d (tag %0d): %s expected %0d, got %0d", name, exp.index,
                       exp.desc.user_tag, field, expected_value, got));
  endfunction

  function void on_report(int unsigned slot, pbd_report_t report, logic [63:0] payload[$], bit written,
                          int unsigned extent = 0);
    pbd_expect exp;
    bit        decoded;
    bit        burst;

    reports++;
    outcome_count[report.outcome]++;
    tally[CNT_REPORTS]++;
    case (report.outcome)
      OUT_GOOD:         tally[CNT_GOOD]++;
      OUT_BAD:          tally[CNT_BAD]++;
      OUT_NOT_DETECTED: tally[CNT_NOT_DETECTED]++;
      OUT_REJECTED:     tally[CNT_REJECTED]++;
      OUT_DROPPED:      tally[CNT_DROPPED]++;
      OUT_FLUSHED:      tally[CNT_FLUSHED]++;
      default: ;
    endcase
    if (report.collision) tally[CNT_COLLISION]++;
    if (report.ecc_corrected || report.ecc_uncorrectable) tally[CNT_ECC_FLAGGED]++;
    if (expected.size() == 0) begin
      tb_error($sformatf("%s: report at slot %0d with no descriptor owed (tag %0d)", name, slot,
                         report.user_tag));
      return;
    end
    exp = expected.pop_front();
    history.push_back(report);
    history_blocks.push_back(exp.par.cb);
    history_written.push_back(written);
    plan_cov.on_report(report, exp.desc, exp.accepted);
    tb_info($sformatf("%s report %0d tag %0d outcome %0d reason %0d iter %0d esn0 %0d timing %0d freq %0d",
                      name, exp.index, report.user_tag, report.outcome, report.reason, report.iterations,
                      report.esn0, report.timing, report.freq));

    // identity and ring order
    if (report.ring_index != 16'(exp.index)) mismatch(exp, "ring_index", exp.index, report.ring_index);
    if (slot != exp.index % plan_ring_size()) mismatch(exp, "ring slot", exp.index % plan_ring_size(), slot);
    if (!exp.fetch_error) begin
      if (report.start != exp.desc.start) mismatch(exp, "start", exp.desc.start, report.start);
      if (report.user_tag != exp.desc.user_tag) mismatch(exp, "user_tag", exp.desc.user_tag, report.user_tag);
      if (report.superframe != exp.desc.superframe) mismatch(exp, "superframe", exp.desc.superframe, report.superframe);
      if (report.modulation != exp.desc.modulation) mismatch(exp, "modulation", exp.desc.modulation, report.modulation);
    end
    if (report.rsvd3 != 0) mismatch(exp, "reserved bits", 0, report.rsvd3);
    block_fields(exp, report);

    // Blocks decoded before a drop or flush can reach the payload slot, but
    // never past the words of the whole payload
    if (report.outcome inside {OUT_DROPPED, OUT_FLUSHED} && extent > (exp.desc.a_bits + 63) / 64) begin
      mismatch(exp, "payload words written for a slot ended early", (exp.desc.a_bits + 63) / 64, extent);
    end

    // invariant: good means syndrome, CRC and the payload all right
    if (report.outcome == OUT_GOOD || report.payload_good) begin
      if (!(report.payload_good && report.syndrome_ok && report.crc_ok && report.outcome == OUT_GOOD)) begin
        mismatch(exp, "good flags {outcome,payload_good,syndrome,crc}", 0,
                 {report.outcome, report.payload_good, report.syndrome_ok, report.crc_ok});
      end
      if (exp.slot == null || exp.slot.kind != KIND_BURST || exp.slot.payload.size() != payload.size()) begin
        tb_error($sformatf("%s report %0d: good payload for a slot without a burst", name, exp.index));
      end else begin
        foreach (payload[w]) if (payload[w] !== exp.slot.payload[w]) begin
          tb_error($sformatf("%s report %0d: good payload word %0d is %h, expected %h", name, exp.index, w,
                             payload[w], exp.slot.payload[w]));
        end
      end
    end

    // gap, overflow and flush rules
    if (special_outcome(exp, report, written)) begin
      sample_transition(exp, report);
      return;
    end
    if (check_arrival) arrival_check(exp, report);

    decoded = report.outcome == OUT_GOOD || report.outcome == OUT_BAD;
    if (decoded != written) mismatch(exp, "payload written", decoded, written);

    burst = exp.slot != null && exp.slot.kind == KIND_BURST;
    if (!exp.accepted) begin
      if (report.reason != exp.reason) mismatch(exp, "reason", exp.reason, report.reason);
      if (report.outcome != outcome_of(exp.reason)) mismatch(exp, "outcome", outcome_of(exp.reason), report.outcome);
      unreached(exp, report);
      if (exp.reason inside {RSN_PARITY, RSN_FETCH, RSN_UNSUPPORTED} &&
          (report.bg2 || report.zc != 0 || report.cb_last != 0)) begin
        mismatch(exp, "{bg2,zc,cb_last} of an entry without code parameters", 0,
                 {report.bg2, report.zc, report.cb_last});
      end
    end else begin
      if (report.epoch != exp.epoch) mismatch(exp, "epoch", exp.epoch, report.epoch);
      if (report.bg2 != exp.par.bg2) mismatch(exp, "bg2", exp.par.bg2, report.bg2);
      if (report.zc != exp.par.zc) mismatch(exp, "zc", exp.par.zc, report.zc);
      if (report.collision != flag_expected(FLAG_COLLISION, exp)) begin
        mismatch(exp, "collision", flag_expected(FLAG_COLLISION, exp), report.collision);
      end
      if (report.ecc_corrected != flag_expected(FLAG_CORRECTED, exp) && !ecc_corr_free.exists(exp.desc.user_tag)) begin
        mismatch(exp, "ecc_corrected", flag_expected(FLAG_CORRECTED, exp), report.ecc_corrected);
      end
      if (report.ecc_uncorrectable != flag_expected(FLAG_UNCORRECTABLE, exp)) begin
        mismatch(exp, "ecc_uncorrectable", flag_expected(FLAG_UNCORRECTABLE, exp), report.ecc_uncorrectable);
      end
      if (burst && (flag_expected(FLAG_COLLISION, exp) || flag_expected(FLAG_UNCORRECTABLE, exp))) begin
        if (!(report.outcome inside {OUT_GOOD, OUT_BAD})) mismatch(exp, "outcome (decoded)", OUT_BAD, report.outcome);
        if (!report.esn0_valid) mismatch(exp, "esn0_valid", 1, 0);
      end else if (burst && exp.slot.fail_block >= 0 && exp.slot.esn0_q8 >= good_min_esn0_q8) begin
        failed_block(exp, report, payload);
      end else if (burst && exp.slot.esn0_q8 >= good_min_esn0_q8) begin
        if (report.outcome != OUT_GOOD) mismatch(exp, "outcome", OUT_GOOD, report.outcome);
        if (report.reason != RSN_NONE) mismatch(exp, "reason", RSN_NONE, report.reason);
        if (!report.esn0_valid) mismatch(exp, "esn0_valid", 1, 0);
        if (!report.uw_ok) mismatch(exp, "uw_ok", 1, 0);
        if (report.uw_errors > exp.set.uw_thr) mismatch(exp, "uw_errors", exp.set.uw_thr, report.uw_errors);
        if (exp.set.early_stop) begin
          if (report.iterations == 0 || report.iterations > max_iter_of(exp.set)) begin
            mismatch(exp, "iterations", max_iter_of(exp.set), report.iterations);
          end
        end else if (report.iterations != max_iter_of(exp.set)) begin
          mismatch(exp, "iterations", max_iter_of(exp.set), report.iterations);
        end
      end else if (exp.slot != null && exp.slot.kind == KIND_BAD_CRC && exp.slot.esn0_q8 >= good_min_esn0_q8) begin
        // sent with one CRC24A bit inverted, so the decode can never be good
        if (report.outcome != OUT_BAD) mismatch(exp, "outcome (CRC24A inverted)", OUT_BAD, report.outcome);
        if (report.reason != RSN_NONE) mismatch(exp, "reason", RSN_NONE, report.reason);
        if (report.crc_ok) mismatch(exp, "crc_ok (CRC24A inverted)", 0, 1);
        if (!report.esn0_valid) mismatch(exp, "esn0_valid", 1, 0);
      end else if (exp.slot == null || exp.slot.kind != KIND_BURST) begin
        if (report.outcome != OUT_NOT_DETECTED) mismatch(exp, "outcome", OUT_NOT_DETECTED, report.outcome);
        if (report.reason != RSN_NOT_DETECTED) mismatch(exp, "reason", RSN_NOT_DETECTED, report.reason);
        unreached(exp, report);
      end
    end
    if (burst && exp.accepted && check_estimates && report.esn0_valid && exp.slot.esn0_q8 >= 0) begin
      if (second_terminal(exp.slot)) begin
        tb_info($sformatf("%s report %0d (tag %0d): measurement bounds not checked, a second burst shares the slot",
                          name, exp.index, exp.desc.user_tag));
      end else accuracy_check(exp, report);
    end
    if (!exp.fetch_error && report.axi_error && write_errors == 0) mismatch(exp, "axi_error", 0, 1);

    sample_transition(exp, report);
  endfunction

  // ------------------------------------------------------------------------
  // Code blocks
  // ------------------------------------------------------------------------

  // Block count and failed blocks of report word 3. Both are undefined for a
  // dropped or flushed slot.
  function void block_fields(pbd_expect exp, pbd_report_t report);
    if (report.outcome inside {OUT_REJECTED, OUT_NOT_DETECTED}) begin
      if (report.cb_failed != 0) mismatch(exp, "cb_failed of a slot without a decode", 0, report.cb_failed);
      return;
    end
    if (!(report.outcome inside {OUT_GOOD, OUT_BAD})) return;
    if (report.cb_last != exp.par.cb - 1) mismatch(exp, "cb_last", exp.par.cb - 1, report.cb_last);
    if (report.cb_failed > exp.par.cb) mismatch(exp, "cb_failed above the block count", exp.par.cb, report.cb_failed);
    if (report.syndrome_ok && report.crc_ok && report.cb_failed != 0) begin
      mismatch(exp, "cb_failed with syndrome and CRC good", 0, report.cb_failed);
    end
    if (report.cb_failed == 0 && !report.syndrome_ok) mismatch(exp, "syndrome_ok with no failed block", 1, 0);
  endfunction

  // Bit i of a packed payload, bit 0 first
  function bit payload_bit(logic [63:0] words[$], int unsigned i);
    return words[i / 64][8 * ((i % 64) / 8) + 7 - i % 8];
  endfunction

  // Payload bits of block r: from first up to but not including last
  function void block_span(code_par_t par, int unsigned block, output int unsigned first, output int unsigned last);
    first = block == 0 ? 0 : block * (par.kprime - 24) - par.known;
    last  = (block + 1) * (par.kprime - 24) - par.known;
  endfunction

  // One block was sent as random bits. It alone can fail, so the decode is
  // bad, and the blocks around it must still land in the slot.
  function void failed_block(pbd_expect exp, pbd_report_t report, logic [63:0] payload[$]);
    int unsigned first;
    int unsigned last;
    int unsigned wrong;
    if (report.outcome != OUT_BAD) mismatch(exp, "outcome (one block sent as random bits)", OUT_BAD, report.outcome);
    if (report.reason != RSN_NONE) mismatch(exp, "reason", RSN_NONE, report.reason);
    if (report.payload_good || report.crc_ok || report.syndrome_ok) begin
      mismatch(exp, "{payload_good,crc_ok,syndrome_ok} (one block sent as random bits)", 0,
               {report.payload_good, report.crc_ok, report.syndrome_ok});
    end
    if (report.cb_failed != 1) mismatch(exp, "cb_failed", 1, report.cb_failed);
    if (!report.esn0_valid) mismatch(exp, "esn0_valid", 1, 0);
    if (report.iterations != max_iter_of(exp.set)) mismatch(exp, "iterations", max_iter_of(exp.set), report.iterations);
    if (report.outcome != OUT_BAD || payload.size() != exp.slot.payload.size()) return;
    for (int unsigned block = 0; block < exp.par.cb; block++) begin
      if (int'(block) == exp.slot.fail_block) continue;
      block_span(exp.par, block, first, last);
      if (last > exp.desc.a_bits) last = exp.desc.a_bits;
      wrong = 0;
      for (int unsigned i = first; i < last; i++) begin
        if (payload_bit(payload, i) !== payload_bit(exp.slot.payload, i)) wrong++;
      end
      if (wrong != 0) mismatch(exp, $sformatf("payload bits of good block %0d in error", block), 0, wrong);
    end
  endfunction

  localparam int FLAG_COLLISION = 0;
  localparam int FLAG_CORRECTED = 1;
  localparam int FLAG_UNCORRECTABLE = 2;

  function bit flag_expected(int flag, pbd_expect exp);
    int unsigned tag = exp.desc.user_tag;
    case (flag)
      FLAG_COLLISION: return collision_expected.exists(tag) && collision_expected[tag];
      FLAG_CORRECTED: return ecc_corr_expected.exists(tag) && ecc_corr_expected[tag];
      default:        return ecc_uncorr_expected.exists(tag) && ecc_uncorr_expected[tag];
    endcase
  endfunction

  // Fields of stages that the slot did not reach read as zero
  function void unreached(pbd_expect exp, pbd_report_t report);
    if (report.esn0_valid) mismatch(exp, "esn0_valid", 0, 1);
    if (report.payload_good || report.crc_ok || report.syndrome_ok) mismatch(exp, "decoder flags", 0, 1);
    if (report.iterations != 0) mismatch(exp, "iterations", 0, report.iterations);
    if (report.uw_ok || report.uw_errors != 0) mismatch(exp, "unique-word fields", 0, 1);
    if (report.collision) mismatch(exp, "collision", 0, 1);
    if (report.outcome == OUT_REJECTED && (report.peak != 0 || report.second != 0)) begin
      mismatch(exp, "peak of a rejected entry", 0, report.peak);
    end
  endfunction

  function int unsigned max_iter_of(pbd_settings_t set);
    return set.max_iter == 0 ? 32 : set.max_iter;
  endfunction

  int unsigned ring_size_seen = 16;

  function int unsigned plan_ring_size();
    return ring_size_seen;
  endfunction

  function void final_check(int unsigned posted);
    if (expected.size() != 0) begin
      tb_error($sformatf("%s: %0d descriptors fetched but never reported (first tag %0d)", name,
                         expected.size(), expected[0].desc.user_tag));
    end
  endfunction

  // ------------------------------------------------------------------------
  // Gaps, overflow and flush
  // ------------------------------------------------------------------------

  pbd_report_t       history[$];
  int unsigned       history_blocks[$];
  bit                history_written[$];
  longint unsigned   gap_first[$];
  longint unsigned   gap_count[$];
  longint unsigned   flush_start_w[$];
  longint unsigned   flush_end_w[$];
  bit                overflow_watch;
  bit                check_arrival;
  pbd_report_t       dropped_reports[$];
  pbd_report_t       flushed_reports[$];

  // Write counter uncertainty at a flush end, in samples: register polling
  // and the sample path delay put the observed counter a little late
  int unsigned       flush_margin = 64;

  // Skip floor of the interface specification: the last four forward jumps
  // are held as ranges until the write counter is 16,384 past their end, and
  // a fifth pushes out the oldest, whose end becomes the floor
  longint unsigned   held_end[$];
  longint unsigned   skip_floor[$];

  function void note_gap(longint unsigned first, longint unsigned count);
    longint unsigned last = wrap48(first + count);
    gap_first.push_back(wrap48(first));
    gap_count.push_back(count);
    tally[CNT_GAP]++;
    while (held_end.size() != 0 && not_before(wrap48(first), wrap48(held_end[0] + SBUF_DEPTH))) begin
      void'(held_end.pop_front());
    end
    if (held_end.size() == 4) skip_floor.push_back(held_end.pop_front());
    held_end.push_back(last);
  endfunction

  // Whether a slot's remaining reads started below the floor depends on how
  // far its reads had come, which the ports do not show, so a GAP drop is
  // allowed for every slot whose window starts below a floor
  function bit below_skip_floor(pbd_desc_t desc);
    foreach (skip_floor[n]) begin
      if (!not_before(window_of(desc), skip_floor[n])) return 1;
    end
    return 0;
  endfunction

  function void note_flush_start(longint unsigned written);
    flush_start_w.push_back(wrap48(written));
  endfunction

  function void note_flush_end(longint unsigned written);
    flush_end_w.push_back(wrap48(written));
  endfunction

  function bit in_range(longint unsigned counter, longint unsigned from, longint unsigned length);
    return wrap48(counter - from) < length;
  endfunction

  function bit not_before(longint unsigned counter, longint unsigned mark);
    return wrap48(counter - mark) < (64'd1 << 47);
  endfunction

  function longint unsigned window_of(pbd_desc_t desc);
    return wrap48(desc.start - SEARCH_HALF - MF_HALF);
  endfunction

  function longint unsigned span_length(pbd_desc_t desc);
    return 2 * longint'(desc.nsym) + 2 * (SEARCH_HALF + MF_HALF);
  endfunction

  // Read span from the window start to 32 samples past the slot end, against
  // the skipped counters of each gap and the counter of its first transfer
  function bit span_has_gap(pbd_desc_t desc);
    longint unsigned from = window_of(desc);
    foreach (gap_first[n]) begin
      if (in_range(gap_first[n], from, span_length(desc)) || in_range(from, gap_first[n], gap_count[n] + 1)) return 1;
    end
    return 0;
  endfunction

  // 0: no flush met the slot, 1: its window began before a flush ended,
  // 2: its window began too close to a flush end to tell
  function int flush_class(pbd_desc_t desc, output bit arrived);
    longint unsigned window = window_of(desc);
    longint unsigned last   = wrap48(window + span_length(desc));
    arrived = 0;
    foreach (flush_start_w[n]) begin
      bit              open  = n >= flush_end_w.size();
      longint unsigned ended = open ? wrap48(chan.next_cnt()) : flush_end_w[n];
      longint unsigned lead  = wrap48(window - ended);
      arrived = not_before(flush_start_w[n], last);
      if (lead >= (64'd1 << 47) && wrap48(ended - window) > flush_margin) return 1;
      if (open || lead <= flush_margin || wrap48(ended - window) <= flush_margin) return 2;
    end
    return 0;
  endfunction

  // Search window written before the last flush started
  function bit searched_before_flush(pbd_desc_t desc);
    longint unsigned window_end = wrap48(desc.start + 64 * (longint'(desc.pre) + 1) + SEARCH_HALF + MF_HALF);
    if (flush_start_w.size() == 0) return 0;
    return not_before(flush_start_w[flush_start_w.size() - 1], window_end);
  endfunction

  // Returns 1 when a rule of this group decided the report
  function bit special_outcome(pbd_expect exp, pbd_report_t report, bit written);
    longint unsigned behind;
    int              touched;
    bit              arrived;
    if (!exp.accepted) return 0;

    // A slot that the write counter has also overtaken by a buffer can be
    // dropped for either reason
    if (span_has_gap(exp.desc)) begin
      behind = wrap48(chan.next_cnt() - window_of(exp.desc));
      if (report.outcome != OUT_DROPPED) mismatch(exp, "outcome (gap in the read span)", OUT_DROPPED, report.outcome);
      if (report.reason != RSN_GAP && !(report.reason == RSN_OVERFLOW && behind >= SBUF_DEPTH && behind < (64'd1 << 47))) begin
        mismatch(exp, "reason (gap in the read span)", RSN_GAP, report.reason);
      end
      if (written && exp.par.cb == 1) mismatch(exp, "payload written for a dropped slot", 0, 1);
      if (report.epoch != exp.epoch) mismatch(exp, "epoch", exp.epoch, report.epoch);
      dropped_reports.push_back(report);
      return 1;
    end

    if (report.outcome == OUT_DROPPED && report.reason == RSN_GAP && below_skip_floor(exp.desc)) begin
      if (written && exp.par.cb == 1) mismatch(exp, "payload written for a dropped slot", 0, 1);
      if (report.epoch != exp.epoch) mismatch(exp, "epoch", exp.epoch, report.epoch);
      dropped_reports.push_back(report);
      return 1;
    end

    touched = flush_class(exp.desc, arrived);
    if (touched != 0) begin
      if (report.outcome == OUT_FLUSHED) begin
        if (report.reason != RSN_FLUSH) mismatch(exp, "reason (flushed)", RSN_FLUSH, report.reason);
        if (report.epoch != exp.epoch) mismatch(exp, "epoch", exp.epoch, report.epoch);
        flushed_reports.push_back(report);
        return 1;
      end

      // A slot can only have finished before the flush if its samples had all arrived
      // Detection decides once the search window is written, so a slot can
      // keep NOT_DETECTED while the rest of its span still arrives
      if (touched == 1 && !arrived && !(report.outcome == OUT_NOT_DETECTED && searched_before_flush(exp.desc))) begin
        mismatch(exp, "outcome (window begun, samples still arriving at the flush)", OUT_FLUSHED, report.outcome);
        return 1;
      end
      return 0;
    end

    if (overflow_watch && report.outcome == OUT_DROPPED && report.reason == RSN_OVERFLOW) begin
      behind = wrap48(chan.next_cnt() - window_of(exp.desc));
      if (behind < SBUF_DEPTH || behind >= (64'd1 << 47)) begin
        mismatch(exp, "samples past the window start at an overflow drop", SBUF_DEPTH, behind);
      end
      if (written && exp.par.cb == 1) mismatch(exp, "payload written for a dropped slot", 0, 1);
      if (report.epoch != exp.epoch) mismatch(exp, "epoch", exp.epoch, report.epoch);
      dropped_reports.push_back(report);
      return 1;
    end
    return 0;
  endfunction

  // A decoded slot needs its unique word, which ends no earlier than the
  // slot end less the search half-width, whatever the timing offset
  function void arrival_check(pbd_expect exp, pbd_report_t report);
    longint unsigned last;
    if (!exp.accepted || !(report.outcome inside {OUT_GOOD, OUT_BAD})) return;
    last = wrap48(exp.desc.start + 2 * longint'(exp.desc.nsym) - SEARCH_HALF);
    if (!not_before(chan.next_cnt(), last)) begin
      mismatch(exp, "samples still to come before the unique word ends", 0, wrap48(last - chan.next_cnt()));
    end
  endfunction

  function void sample_transition(pbd_expect exp, pbd_report_t report);
    if (!exp.par.supported || !desc_parity_ok(exp.desc)) return;
    if (last_valid) begin
      cov.transitions.sample(instance_index, last_mod, last_bg2, exp.desc.modulation, exp.par.bg2, report.outcome);
    end
    last_valid = 1;
    last_mod   = exp.desc.modulation;
    last_bg2   = exp.par.bg2;
  endfunction

  // ------------------------------------------------------------------------
  // Measurement accuracy
  // ------------------------------------------------------------------------

  // Allowed error: five standard deviations of the data-aided bound for the
  // known symbols in use, plus one step of the field
  localparam int     DRIFT_LIMIT     = 511;
  real               accuracy_sigmas = 5.0;
  real               roll_off[4]     = '{0.05, 0.1, 0.2, 0.35};

  // Es/N0 limit of the esn0 bound, and Es/N0 of the interpolation error, in
  // dB for each coefficient set
  real               esn0_limit_db[4] = '{15.0, 15.0, 15.0, 15.0};
  real               esn0_floor_db[4] = '{30.0, 30.0, 30.0, 30.0};

  // Count, mean index and spread sum (k - mean)^2 of preamble and postamble
  function void known_spread(int nsym, int preamble, bit postamble, output real count, output real mean,
                             output real spread);
    count  = postamble ? preamble + int'(UW_LEN) : preamble;
    mean   = 0.0;
    spread = 0.0;
    for (int k = 0; k < nsym; k++) if (k < preamble || (postamble && k >= nsym - int'(UW_LEN))) mean += k;
    mean = mean / count;
    for (int k = 0; k < nsym; k++) begin
      if (k < preamble || (postamble && k >= nsym - int'(UW_LEN))) spread += (k - mean) * (k - mean);
    end
  endfunction

  // Variance of the least-squares phase slope caused by a phase random walk
  // of variance walk_var per symbol, in (rad/symbol)^2
  function real walk_slope_var(int nsym, int preamble, bit postamble, real mean, real spread, real walk_var);
    real tail   = 0.0;
    real result = 0.0;
    if (walk_var == 0.0) return 0.0;
    for (int k = nsym - 1; k >= 1; k--) begin
      if (k < preamble || (postamble && k >= nsym - int'(UW_LEN))) tail += (k - mean) / spread;
      result += tail * tail;
    end
    return walk_var * result;
  endfunction

  // The bounds assume white Gaussian noise, which a second burst in the
  // slot's span (an unposted terminal of a contention slot) is not
  function bit second_terminal(pbd_slot_info slot);
    foreach (plan.slots[n]) begin
      pbd_slot_info other = plan.slots[n];
      if (other == slot || other.kind != KIND_BURST) continue;
      if (other.rel_start < slot.rel_start + 2 * slot.nsym && slot.rel_start < other.rel_start + 2 * other.nsym) begin
        return 1;
      end
    end
    return 0;
  endfunction

  function void accuracy_field(pbd_expect exp, string field, int expected_value, int got, real sigma, real step);
    real limit = accuracy_sigmas * sigma / step + 1.0;
    int  error = got - expected_value;
    if (error > limit || -error > limit) begin
      tb_error($sformatf("%s report %0d (tag %0d): %s expected %0d, got %0d, off by %0d where %.1f is allowed",
                         name, exp.index, exp.desc.user_tag, field, expected_value, got, error < 0 ? -error : error,
                         limit));
    end
  endfunction

  // Above the limit of its coefficient set the report may fall as far as the
  // Es/N0 seen through the interpolation error, rho rho_i / (rho + rho_i),
  // and it is still held to the Es/N0 sent from above
  function void esn0_check(pbd_expect exp, int got, real rho, real sigma, int set);
    real limit = accuracy_sigmas * sigma * 256.0 + 1.0;
    real rho_i;
    int  low;
    if (exp.slot.esn0_q8 <= int'(esn0_limit_db[set] * 256.0)) begin
      accuracy_field(exp, "esn0 (Q7.8)", exp.slot.esn0_q8, got, sigma, 1.0 / 256.0);
      return;
    end
    rho_i = $pow(10.0, esn0_floor_db[set] / 10.0);
    low   = int'(2560.0 * $log10(rho * rho_i / (rho + rho_i)));
    if (got - exp.slot.esn0_q8 > limit || low - got > limit) begin
      tb_error($sformatf("%s report %0d (tag %0d): esn0 (Q7.8) expected %0d to %0d, got %0d, where %.1f is allowed",
                         name, exp.index, exp.desc.user_tag, low, exp.slot.esn0_q8, got, limit));
    end
  endfunction

  function void accuracy_check(pbd_expect exp, pbd_report_t report);
    pbd_slot_info slot;
    int           nsym;
    int           preamble;
    int           drift;
    int           region;
    int           known;
    bit           refined;
    real          pi;
    real          rho;
    real          alpha;
    real          xi;
    real          walk;
    real          distance;
    real          count;
    real          mean;
    real          spread;
    real          freq_var;

    slot     = exp.slot;
    nsym     = slot.nsym;
    preamble = 32 * (slot.pre + 1);
    pi       = 3.14159265358979;
    rho      = $pow(10.0, slot.esn0_q8 / 2560.0);
    alpha    = roll_off[exp.set.mf_sel % 4];
    xi       = 1.0 / 12.0 + alpha * alpha * (0.25 - 2.0 / (pi * pi));
    walk     = 2.0 * $pow(chan.phase_noise_of(slot.index), 2.0);
    distance = nsym - preamble / 2.0 - 8.0;
    refined  = rho >= 192.0 * distance * distance / $pow(preamble, 3.0) &&
               48.0 * distance * distance / $pow(preamble, 3.0) <= 100.0;

    // frequency from the preamble, and the postamble where it must refine
    known_spread(nsym, preamble, refined, count, mean, spread);
    freq_var = 1.0 / (8.0 * pi * pi * rho * spread) +
               walk_slope_var(nsym, preamble, refined, mean, spread, walk) / (4.0 * pi * pi);
    accuracy_field(exp, "freq (Q0.16)", slot.foff_q16, int'(report.freq), $sqrt(freq_var), 1.0 / 65536.0);

    // timing at symbol 0 and drift, fitted jointly over preamble and postamble
    known_spread(nsym, preamble, 1'b1, count, mean, spread);
    accuracy_field(exp, "timing (1/256 symbol)", slot.tau_q8, int'(report.timing),
                   $sqrt((1.0 / count + mean * mean / spread) / (8.0 * pi * pi * xi * rho)), 1.0 / 256.0);
    drift = chan.drift_of(slot.index);
    if (drift > DRIFT_LIMIT) drift = DRIFT_LIMIT;
    if (drift < -DRIFT_LIMIT) drift = -DRIFT_LIMIT;
    accuracy_field(exp, "drift (2^-22)", drift, int'(report.drift), $sqrt(1.0 / (8.0 * pi * pi * xi * rho * spread)),
                   1.0 / 4194304.0);

    // Es/N0 over preamble, postamble and the full pilot blocks
    region = nsym - preamble - int'(UW_LEN);
    known  = preamble + int'(UW_LEN) + (slot.pilots != 0 ? 4 * (region / 64) : 0);
    esn0_check(exp, int'(report.esn0), rho, 10.0 / $ln(10.0) * $sqrt((1.0 + 2.0 / rho) / known), exp.set.mf_sel % 4);
  endfunction
endclass
