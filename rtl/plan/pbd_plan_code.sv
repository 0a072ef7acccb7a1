// ============================================================================
// pbd_plan_code.sv : sequential code parameter derivation
// ============================================================================

`include "pbd_assert.svh"

module pbd_plan_code
  import pbd_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic            start_i,
    // Start, tag and superframe are checked elsewhere
    /* verilator lint_off UNUSEDSIGNAL */
    input pbd_desc_t       desc_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      [1:0] pay_slot_i,

    output logic      done_o,
    output logic      unsupported_o,
    output pbd_code_t code_o
);

  // ==========================================================================
  // Lifting size table (TS 38.212 Table 5.3.2-1, Z <= 128, ascending)
  // ==========================================================================

  localparam int unsigned LIFT_SIZES = 39;
  localparam int unsigned LIFT_IDX_W = 6;

  function automatic logic [ZC_W-1:0] lift_z(input logic [LIFT_IDX_W-1:0] idx);
    case (idx)
      6'd0:    return 8'd2;
      6'd1:    return 8'd3;
      6'd2:    return 8'd4;
      6'd3:    return 8'd5;
      6'd4:    return 8'd6;
      6'd5:    return 8'd7;
      6'd6:    return 8'd8;
      6'd7:    return 8'd9;
      6'd8:    return 8'd10;
      6'd9:    return 8'd11;
      6'd10:   return 8'd12;
      6'd11:   return 8'd13;
      6'd12:   return 8'd14;
      6'd13:   return 8'd15;
      6'd14:   return 8'd16;
      6'd15:   return 8'd18;
      6'd16:   return 8'd20;
      6'd17:   return 8'd22;
      6'd18:   return 8'd24;
      6'd19:   return 8'd26;
      6'd20:   return 8'd28;
      6'd21:   return 8'd30;
      6'd22:   return 8'd32;
      6'd23:   return 8'd36;
      6'd24:   return 8'd40;
      6'd25:   return 8'd44;
      6'd26:   return 8'd48;
      6'd27:   return 8'd52;
      6'd28:   return 8'd56;
      6'd29:   return 8'd60;
      6'd30:   return 8'd64;
      6'd31:   return 8'd72;
      6'd32:   return 8'd80;
      6'd33:   return 8'd88;
      6'd34:   return 8'd96;
      6'd35:   return 8'd104;
      6'd36:   return 8'd112;
      6'd37:   return 8'd120;
      default: return 8'd128;
    endcase
  endfunction

  function automatic logic [2:0] lift_set(input logic [LIFT_IDX_W-1:0] idx);
    case (idx)
      6'd0:    return 3'd0;
      6'd1:    return 3'd1;
      6'd2:    return 3'd0;
      6'd3:    return 3'd2;
      6'd4:    return 3'd1;
      6'd5:    return 3'd3;
      6'd6:    return 3'd0;
      6'd7:    return 3'd4;
      6'd8:    return 3'd2;
      6'd9:    return 3'd5;
      6'd10:   return 3'd1;
      6'd11:   return 3'd6;
      6'd12:   return 3'd3;
      6'd13:   return 3'd7;
      6'd14:   return 3'd0;
      6'd15:   return 3'd4;
      6'd16:   return 3'd2;
      6'd17:   return 3'd5;
      6'd18:   return 3'd1;
      6'd19:   return 3'd6;
      6'd20:   return 3'd3;
      6'd21:   return 3'd7;
      6'd22:   return 3'd0;
      6'd23:   return 3'd4;
      6'd24:   return 3'd2;
      6'd25:   return 3'd5;
      6'd26:   return 3'd1;
      6'd27:   return 3'd6;
      6'd28:   return 3'd3;
      6'd29:   return 3'd7;
      6'd30:   return 3'd0;
      6'd31:   return 3'd4;
      6'd32:   return 3'd2;
      6'd33:   return 3'd5;
      6'd34:   return 3'd1;
      6'd35:   return 3'd6;
      6'd36:   return 3'd3;
      6'd37:   return 3'd7;
      default: return 3'd0;
    endcase
  endfunction

  // Kb * Z for Kb of 6, 8, 9, 10 and 22, built at elaboration
  localparam int unsigned KB_CLASSES = 5;

  typedef logic [KB_CLASSES-1:0][LIFT_SIZES-1:0][K_W:0] kbz_table_t;

  function automatic kbz_table_t kbz_build();
    kbz_table_t table_value;
    int unsigned kb_list[KB_CLASSES] = '{6, 8, 9, 10, 22};
    for (int unsigned kb_class = 0; kb_class < KB_CLASSES; kb_class++) begin
      for (int unsigned idx = 0; idx < LIFT_SIZES; idx++) begin
        table_value[kb_class][idx] = (K_W + 1)'(kb_list[kb_class] * lift_z(LIFT_IDX_W'(idx)));
      end
    end
    return table_value;
  endfunction

  localparam kbz_table_t KBZ_TABLE = kbz_build();

  // Segmentation bounds: C blocks carry up to Kcb bits for C = 1 and
  // C (Kcb - 24) beyond, and add 24 C CRC24B bits once C > 1
  localparam int unsigned DIV_W = A_W + 1;

  typedef logic [1:0][MAX_CB-1:0][DIV_W-1:0] cb_bound_t;
  typedef logic [MAX_CB-1:0][DIV_W-1:0] cb_crc_t;

  function automatic cb_bound_t cb_bound_build();
    cb_bound_t   table_value;
    int unsigned kcb;
    for (int unsigned graph = 0; graph < 2; graph++) begin
      kcb = (graph == 1) ? KCB_BG2 : KCB_BG1;
      table_value[graph][0] = DIV_W'(kcb);
      for (int unsigned blocks = 2; blocks <= MAX_CB; blocks++) begin
        table_value[graph][blocks-1] = DIV_W'(blocks * (kcb - CRC_W));
      end
    end
    return table_value;
  endfunction

  function automatic cb_crc_t cb_crc_build();
    cb_crc_t table_value;
    table_value[0] = '0;
    for (int unsigned blocks = 2; blocks <= MAX_CB; blocks++) begin
      table_value[blocks-1] = DIV_W'(blocks * CRC_W);
    end
    return table_value;
  endfunction

  localparam cb_bound_t CB_BOUND = cb_bound_build();
  localparam cb_crc_t CB_CRC = cb_crc_build();

  // One restoring step of a division by the block count, which is at most 9,
  // so the remainder fits in four bits
  typedef struct packed {
    logic       quotient;
    logic [3:0] remainder;
  } div_step_t;

  function automatic div_step_t div_step(input logic [3:0] remainder, input logic bit_in,
                                         input logic [CB_W:0] divisor);
    div_step_t result;
    logic [4:0] trial;
    trial = {remainder, bit_in};
    result.quotient = (trial >= divisor);
    result.remainder = result.quotient ? 4'(trial - divisor) : 4'(trial);
    return result;
  endfunction

  // ==========================================================================
  // Sequencer
  // ==========================================================================

  typedef enum logic [4:0] {
    ST_IDLE,
    ST_REGION,
    ST_PILOTS,
    ST_BITS,
    ST_RATE,
    ST_GRAPH,
    ST_COUNT,
    ST_DIVIDE,
    ST_SHARE,
    ST_BLOCK,
    ST_LIFT,
    ST_SIZES,
    ST_FILLER,
    ST_SPAN,
    ST_COLUMNS,
    ST_LAYERS,
    ST_DONE
  } state_e;

  localparam int unsigned REGION_W = NSYM_W + 1;
  localparam int unsigned PROD_W = 22;
  localparam int unsigned STEP_W = $clog2(DIV_W);

  state_e state_q, state_d;
  logic      [    NSYM_W-1:0] nsym_q;
  pbd_pre_e                   pre_q;
  pbd_mod_e                   modulation_q;
  logic                       pilots_on_q;
  logic      [       A_W-1:0] a_bits_q;
  logic      [           1:0] pay_slot_q;
  logic                       fields_bad_q;
  logic      [  REGION_W-1:0] region_q;
  logic      [  REGION_W-1:0] data_syms_q;
  logic      [           2:0] qm_q;
  logic      [       E_W-1:0] g_bits_q;
  logic      [     DIV_W-1:0] b_bits_q;
  logic      [    PROD_W-1:0] a_scaled_q;
  logic      [    PROD_W-1:0] g_scaled_q;
  logic                       bg2_q;
  logic      [      CB_W-1:0] cb_last_q;
  logic      [    STEP_W-1:0] step_q;
  logic      [     DIV_W-1:0] length_q;
  logic      [           3:0] length_rem_q;
  logic      [     DIV_W-1:0] syms_q;
  logic      [           3:0] syms_rem_q;
  logic      [         K_W:0] kprime_q;
  logic      [           3:0] known_q;
  logic      [      CB_W-1:0] e_split_q;
  logic                       e_extra_q;
  logic      [       E_W-1:0] e_q;
  logic      [       E_W-1:0] e_largest_q;
  logic      [           4:0] kb_q;
  logic      [           2:0] kb_class_q;
  logic      [           2:0] ils_q;
  logic      [LIFT_IDX_W-1:0] lift_idx_q;
  logic      [      ZC_W-1:0] zc_q;
  logic                       zc_found_q;
  logic      [       K_W-1:0] k_q;
  logic      [     NCB_W-1:0] ncb_q;
  logic      [       K_W-1:0] filler_q;
  logic      [         E_W:0] rate_need_q;
  logic      [         E_W:0] span_q;
  logic      [         E_W:0] covered_q;
  logic      [     LAYER_W:0] columns_q;
  logic      [   LAYER_W-1:0] layers_q;
  logic                       unsupported_q;

  // ==========================================================================
  // Combinational helpers
  // ==========================================================================

  logic      [  REGION_W-1:0] preamble;
  logic      [           5:0] region_tail;
  logic      [    NSYM_W-1:0] pilot_count;
  logic      [       E_W-1:0] e_value;
  logic      [      ZC_W-1:0] lift_value;
  logic      [         K_W:0] kb_z;
  logic      [         E_W:0] e_plus_f;
  logic      [     LAYER_W:0] columns_tx;
  // The span never exceeds Ncb, so the top bit of the layer count is always zero
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [     LAYER_W:0] layers_raw;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                       fields_bad;
  logic                       slot_overflow;
  logic      [         A_W:0] slot_bits;
  logic                       bg2_select;
  logic      [        CB_W:0] cb_count;
  logic                       cb_covered;
  div_step_t                  length_step;
  div_step_t                  syms_step;

  assign preamble    = REGION_W'({pre_q, 5'd0}) + REGION_W'(32);
  assign region_tail = region_q[5:0];
  assign lift_value  = lift_z(lift_idx_q);
  assign kb_z        = KBZ_TABLE[kb_class_q][lift_idx_q];
  assign e_plus_f    = (E_W + 1)'(e_largest_q) + (E_W + 1)'(filler_q);
  assign columns_tx  = columns_q + (LAYER_W + 1)'(2);
  assign layers_raw  = columns_tx - (LAYER_W + 1)'(bg2_q ? BG2_SYS_COLS : BG1_SYS_COLS);

  always_comb begin
    pilot_count = NSYM_W'({region_q[REGION_W-2:6], 2'b00});
    if (region_tail > 6'd60) begin
      pilot_count = pilot_count + NSYM_W'(region_tail - 6'd60);
    end
    if (!pilots_on_q) begin
      pilot_count = '0;
    end
  end

  always_comb begin
    unique case (qm_q)
      3'd1:    e_value = E_W'(data_syms_q);
      3'd2:    e_value = E_W'({data_syms_q, 1'b0});
      3'd3:    e_value = E_W'({data_syms_q, 1'b0}) + E_W'(data_syms_q);
      default: e_value = E_W'({data_syms_q, 2'b00});
    endcase
  end

  assign bg2_select = (a_bits_q <= A_W'(292)) || (a_scaled_q <= g_scaled_q);

  // Reserved setting 3 is taken as the 512-byte slot
  always_comb begin
    unique case (pay_slot_q)
      2'd1:    slot_bits = (A_W + 1)'(8 * 1024);
      2'd2:    slot_bits = (A_W + 1)'(8 * 2048);
      default: slot_bits = (A_W + 1)'(8 * 512);
    endcase
  end

  assign slot_overflow = (A_W + 1)'(a_bits_q) > slot_bits;

  assign cb_count = (CB_W + 1)'(cb_last_q) + (CB_W + 1)'(1);
  assign cb_covered = b_bits_q <= CB_BOUND[bg2_q][cb_last_q];
  assign length_step = div_step(length_rem_q, length_q[DIV_W-1], cb_count);
  assign syms_step = div_step(syms_rem_q, syms_q[DIV_W-1], cb_count);

  assign fields_bad = (desc_i.nsym < NSYM_W'(MIN_SYMBOLS)) ||
                      (desc_i.nsym > NSYM_W'(MAX_SYMBOLS)) ||
                      (desc_i.rv != '0) || (desc_i.rsvd0 != '0) ||
                      (desc_i.rsvd1 != '0) || (desc_i.a_bits == '0);

  // ==========================================================================
  // State and datapath
  // ==========================================================================

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      ST_IDLE:    if (start_i) state_d = ST_REGION;
      ST_REGION:  state_d = ST_PILOTS;
      ST_PILOTS:  state_d = ST_BITS;
      ST_BITS:    state_d = ST_RATE;
      ST_RATE:    state_d = ST_GRAPH;
      ST_GRAPH:   state_d = ST_COUNT;
      ST_COUNT: begin
        if (cb_covered || cb_last_q == CB_W'(MAX_CB - 1)) begin
          state_d = ST_DIVIDE;
        end
      end
      ST_DIVIDE:  if (step_q == STEP_W'(DIV_W - 1)) state_d = ST_SHARE;
      ST_SHARE:   state_d = ST_BLOCK;
      ST_BLOCK:   state_d = ST_LIFT;
      ST_LIFT: begin
        if (kb_z >= kprime_q || lift_idx_q == LIFT_IDX_W'(LIFT_SIZES - 1)) begin
          state_d = ST_SIZES;
        end
      end
      ST_SIZES:   state_d = ST_FILLER;
      ST_FILLER:  state_d = ST_SPAN;
      ST_SPAN:    state_d = ST_COLUMNS;
      ST_COLUMNS: if (covered_q >= span_q || !zc_found_q) state_d = ST_LAYERS;
      ST_LAYERS:  state_d = ST_DONE;
      ST_DONE:    state_d = ST_IDLE;
      default:    state_d = ST_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= ST_IDLE;
      nsym_q        <= '0;
      pre_q         <= PRE_32;
      modulation_q  <= MOD_PI2BPSK;
      pilots_on_q   <= 1'b0;
      a_bits_q      <= '0;
      pay_slot_q    <= '0;
      fields_bad_q  <= 1'b0;
      region_q      <= '0;
      data_syms_q   <= '0;
      qm_q          <= '0;
      g_bits_q      <= '0;
      b_bits_q      <= '0;
      a_scaled_q    <= '0;
      g_scaled_q    <= '0;
      bg2_q         <= 1'b0;
      cb_last_q     <= '0;
      step_q        <= '0;
      length_q      <= '0;
      length_rem_q  <= '0;
      syms_q        <= '0;
      syms_rem_q    <= '0;
      kprime_q      <= '0;
      known_q       <= '0;
      e_split_q     <= '0;
      e_extra_q     <= 1'b0;
      e_q           <= '0;
      e_largest_q   <= '0;
      kb_q          <= '0;
      kb_class_q    <= '0;
      ils_q         <= '0;
      lift_idx_q    <= '0;
      zc_q          <= '0;
      zc_found_q    <= 1'b0;
      k_q           <= '0;
      ncb_q         <= '0;
      filler_q      <= '0;
      rate_need_q   <= '0;
      span_q        <= '0;
      covered_q     <= '0;
      columns_q     <= '0;
      layers_q      <= '0;
      unsupported_q <= 1'b0;
    end else begin
      state_q <= state_d;
      unique case (state_q)
        ST_IDLE: begin
          if (start_i) begin
            nsym_q       <= desc_i.nsym;
            pre_q        <= desc_i.pre;
            modulation_q <= desc_i.modulation;
            pilots_on_q  <= desc_i.pilots;
            a_bits_q     <= desc_i.a_bits;
            pay_slot_q   <= pay_slot_i;
            fields_bad_q <= fields_bad;
          end
        end

        // Data region, bits per symbol and payload slot
        ST_REGION: begin
          region_q      <= REGION_W'(nsym_q) - preamble - REGION_W'(UW_LEN);
          qm_q          <= 3'(modulation_q) + 3'd1;
          b_bits_q      <= DIV_W'(a_bits_q) + DIV_W'(CRC_W);
          unsupported_q <= fields_bad_q || slot_overflow;
        end

        ST_PILOTS: begin
          data_syms_q <= region_q - REGION_W'(pilot_count);
          if (region_q[REGION_W-1] || region_q == REGION_W'(pilot_count)) begin
            unsupported_q <= 1'b1;
          end
        end

        ST_BITS: begin
          g_bits_q <= e_value;
        end

        // Rate products for the base graph choice
        ST_RATE: begin
          a_scaled_q <= PROD_W'(a_bits_q) * PROD_W'(100);
          g_scaled_q <= PROD_W'(g_bits_q) * PROD_W'(67);
        end

        ST_GRAPH: begin
          bg2_q     <= bg2_select;
          cb_last_q <= '0;
        end

        // Block count, one candidate per cycle
        ST_COUNT: begin
          if (cb_covered || cb_last_q == CB_W'(MAX_CB - 1)) begin
            length_q     <= b_bits_q + CB_CRC[cb_last_q];
            length_rem_q <= '0;
            syms_q       <= DIV_W'(data_syms_q);
            syms_rem_q   <= '0;
            step_q       <= '0;
            if (!cb_covered) begin
              unsupported_q <= 1'b1;
            end
          end else begin
            cb_last_q <= cb_last_q + 1'b1;
          end
        end

        // Block length and symbols per block, one quotient bit per cycle
        ST_DIVIDE: begin
          length_q     <= {length_q[DIV_W-2:0], length_step.quotient};
          length_rem_q <= length_step.remainder;
          syms_q       <= {syms_q[DIV_W-2:0], syms_step.quotient};
          syms_rem_q   <= syms_step.remainder;
          step_q       <= step_q + 1'b1;
        end

        // Rounding up leaves C K' - B - 24 C known bits
        ST_SHARE: begin
          kprime_q  <= (K_W + 1)'(length_q) + (K_W + 1)'(length_rem_q != '0);
          known_q   <= (length_rem_q != '0) ? 4'(cb_count - (CB_W + 1)'(length_rem_q)) : '0;
          e_split_q <= CB_W'(cb_count - (CB_W + 1)'(syms_rem_q));
          e_extra_q <= (syms_rem_q != '0);
        end

        ST_BLOCK: begin
          e_q <= E_W'(syms_q) * E_W'(qm_q);
          if (!bg2_q) begin
            kb_q       <= 5'd22;
            kb_class_q <= 3'd4;
          end else if (kprime_q > (K_W + 1)'(640)) begin
            kb_q       <= 5'd10;
            kb_class_q <= 3'd3;
          end else if (kprime_q > (K_W + 1)'(560)) begin
            kb_q       <= 5'd9;
            kb_class_q <= 3'd2;
          end else if (kprime_q > (K_W + 1)'(192)) begin
            kb_q       <= 5'd8;
            kb_class_q <= 3'd1;
          end else begin
            kb_q       <= 5'd6;
            kb_class_q <= 3'd0;
          end
          lift_idx_q <= '0;
        end

        // One table entry per cycle
        ST_LIFT: begin
          if (kb_z >= kprime_q) begin
            zc_q       <= lift_value;
            ils_q      <= lift_set(lift_idx_q);
            zc_found_q <= 1'b1;
          end else if (lift_idx_q == LIFT_IDX_W'(LIFT_SIZES - 1)) begin
            zc_q          <= '0;
            zc_found_q    <= 1'b0;
            unsupported_q <= 1'b1;
          end else begin
            lift_idx_q <= lift_idx_q + 1'b1;
          end
        end

        // The smallest share is that of block 0
        ST_SIZES: begin
          if (bg2_q) begin
            k_q   <= K_W'(zc_q) * K_W'(BG2_SYS_COLS);
            ncb_q <= NCB_W'(zc_q) * NCB_W'(BG2_COLS - 2);
          end else begin
            k_q   <= K_W'(zc_q) * K_W'(BG1_SYS_COLS);
            ncb_q <= NCB_W'(zc_q) * NCB_W'(BG1_COLS - 2);
          end
          e_largest_q <= e_extra_q ? e_q + E_W'(qm_q) : e_q;
          rate_need_q <= (E_W + 1)'(kprime_q) + (E_W + 1)'({zc_q, 1'b0});
        end

        // Rate check on block 0
        ST_FILLER: begin
          filler_q <= k_q - K_W'(kprime_q);
          if (rate_need_q > (E_W + 1)'(e_q)) begin
            unsupported_q <= 1'b1;
          end
        end

        ST_SPAN: begin
          span_q    <= (e_plus_f < (E_W + 1)'(ncb_q)) ? e_plus_f : (E_W + 1)'(ncb_q);
          covered_q <= '0;
          columns_q <= '0;
        end

        // Ceiling division of the span by Zc
        ST_COLUMNS: begin
          if (covered_q < span_q && zc_found_q) begin
            covered_q <= covered_q + (E_W + 1)'(zc_q);
            columns_q <= columns_q + 1'b1;
          end
        end

        // A code with bits past the last LLR row is refused. The rate rule of
        // the graph choice keeps every BG1 code within 35 columns, so this
        // never fires on a real entry.
        ST_LAYERS: begin
          if (columns_tx > (LAYER_W + 1)'(LLR_ROWS)) begin
            unsupported_q <= 1'b1;
          end
          if (columns_tx < (LAYER_W + 1)'(CORE_LAYERS) + (LAYER_W + 1)'(bg2_q ? BG2_SYS_COLS
                                                                               : BG1_SYS_COLS)) begin
            layers_q <= LAYER_W'(CORE_LAYERS);
          end else begin
            layers_q <= LAYER_W'(layers_raw);
          end
        end

        default: ;
      endcase
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign done_o        = (state_q == ST_DONE);
  assign unsupported_o = unsupported_q;

  always_comb begin
    code_o           = '0;
    code_o.bg2       = bg2_q;
    code_o.ils       = ils_q;
    code_o.zc        = zc_q;
    code_o.kb        = kb_q;
    code_o.kprime    = K_W'(kprime_q);
    code_o.k         = k_q;
    code_o.filler    = filler_q;
    code_o.ncb       = ncb_q;
    code_o.e         = e_q;
    code_o.data_syms = NSYM_W'(data_syms_q);
    code_o.qm        = qm_q;
    code_o.layers    = layers_q;
    code_o.cb_last   = cb_last_q;
    code_o.known     = known_q;
    code_o.e_split   = e_split_q;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `PBD_ASSERT(a_start_when_idle, start_i |-> state_q == ST_IDLE)
  `PBD_ASSERT(a_lift_bounded, state_q == ST_LIFT |-> lift_idx_q < LIFT_IDX_W'(LIFT_SIZES))
  `PBD_ASSERT(a_count_bounded, state_q == ST_COUNT |-> cb_last_q < CB_W'(MAX_CB))
  `PBD_ASSERT(a_kprime_fits, state_q == ST_SHARE |-> length_q[DIV_W-1:K_W+1] == '0)
  `PBD_ASSERT(
      a_known_below_count,
      done_o |-> known_q < 4'(cb_count) && e_split_q != '0 && (CB_W + 1)'(e_split_q) <= cb_count)
  `PBD_ASSERT(a_rate_met, done_o && !unsupported_q |-> rate_need_q <= (E_W + 1)'(e_q))
  `PBD_ASSERT(a_rows_fit, done_o && !unsupported_q |-> columns_tx <= (LAYER_W + 1)'(LLR_ROWS))
  `PBD_ASSERT(a_single_block_plain,
              done_o && cb_last_q == '0 |-> known_q == '0 && e_split_q == CB_W'(1))

endmodule
