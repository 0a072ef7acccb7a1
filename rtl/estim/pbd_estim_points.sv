// ============================================================================
// pbd_estim_points.sv : known symbols interpolated and correlated
// ============================================================================

`include "pbd_assert.svh"

module pbd_estim_points
  import pbd_pkg::*;
#(
    localparam int unsigned CW      = 16,
    localparam int unsigned TAU_W   = 16,
    localparam int unsigned C_ACC_W = 28,
    localparam int unsigned D_ACC_W = 44,
    localparam int unsigned E_ACC_W = 48,
    localparam int unsigned TERM_W  = 21,
    localparam int unsigned ADDR_W  = 9
) (
    input logic clk_i,
    input logic rst_ni,

    input logic clear_i,

    // Derotated samples of the read, as pbd_estim_seg collects them
    input logic                     store_valid_i,
    input logic        [ADDR_W-1:0] store_addr_i,
    input logic signed [    CW-1:0] store_x_i,
    input logic signed [    CW-1:0] store_y_i,

    input logic                    start_i,
    input logic                    uw_i,
    input logic        [      1:0] set_i,
    input pbd_pre_e                pre_i,
    input logic signed [TAU_W-1:0] tau_i,

    output logic done_o,

    // C term of each on-time point, for the block sums of the postamble gate
    output logic                     term_valid_o,
    output logic signed [TERM_W-1:0] term_re_o,
    output logic signed [TERM_W-1:0] term_im_o,

    // Sums and settings of the pass for pbd_estim_step, held from
    // step_start_o until the next start
    output logic                      step_start_o,
    input  logic                      step_done_i,
    output logic                      uw_o,
    output logic        [        1:0] set_o,
    output pbd_pre_e                  pre_o,
    output logic signed [  TAU_W-1:0] tau_o,
    output logic signed [C_ACC_W-1:0] c_re_o,
    output logic signed [C_ACC_W-1:0] c_im_o,
    output logic signed [D_ACC_W-1:0] d_re_o,
    output logic signed [D_ACC_W-1:0] d_im_o,
    output logic        [E_ACC_W-1:0] e_o
);

  localparam int unsigned DEPTH = 2 * MAX_PREAMBLE + 1;
  localparam int unsigned REACH = 4;
  localparam int unsigned KNOWN_N = 2 * REACH + 1;
  localparam int unsigned MU_W = 14;
  localparam int unsigned W_W = 16;
  localparam int unsigned Z_W = 19;
  localparam int unsigned SLOPE_W = 15;
  localparam int unsigned LEAD = 6;
  localparam int unsigned MID_GUARD = 3;

  typedef logic signed [CW-1:0] word_t;
  typedef logic signed [W_W-1:0] weight_t;
  typedef logic signed [Z_W-1:0] z_t;
  typedef logic signed [SLOPE_W-1:0] slope_t;

  typedef enum logic [2:0] {
    PS_IDLE,
    PS_LEAD,
    PS_RUN,
    PS_DRAIN,
    PS_STEP,
    PS_DONE
  } pass_state_e;

  // ==========================================================================
  // Sample store
  // ==========================================================================

  logic              rd_en;
  logic [ADDR_W-1:0] rd_addr_q;
  logic [  2*CW-1:0] rd_data;

  pbd_ram_1r1w #(
      .DATA_W(2 * CW),
      .DEPTH (DEPTH)
  ) u_store (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .rd_en_i  (rd_en),
      .rd_addr_i(rd_addr_q),
      .rd_data_o(rd_data),
      .wr_en_i  (store_valid_i),
      .wr_addr_i(store_addr_i),
      .wr_data_i({store_y_i, store_x_i})
  );

  // ==========================================================================
  // Sequencer
  // ==========================================================================

  // Point h lies h / 2 symbols after the first known symbol, and the pass
  // runs over h = 2 to last_point. Its Farrow window is the four stored
  // samples from base + h, where base is the integer part of the timing and
  // address 1 holds the sample of the first known symbol.
  localparam logic [ADDR_W-1:0] FIRST_POINT = ADDR_W'(2);

  pass_state_e              state_q;
  logic        [       4:0] step_q;
  logic                     uw_q;
  logic        [       1:0] set_q;
  pbd_pre_e                 pre_q;
  logic signed [ TAU_W-1:0] tau_q;
  logic signed [       2:0] base_q;
  logic        [  MU_W-1:0] mu_q;
  logic        [ADDR_W-1:0] last_point;
  logic        [ADDR_W-1:0] reads_q;
  logic        [ADDR_W-1:0] read_count;
  logic                     reading_q;
  logic                     last_read;
  logic                     drained;
  logic                     step_done;

  assign last_point = uw_q ? ADDR_W'(2 * UW_LEN - 2) : ADDR_W'(64 * (int'(pre_q) + 1) - 4);
  assign read_count = last_point - FIRST_POINT + ADDR_W'(4);
  assign last_read = reading_q && (reads_q == read_count - ADDR_W'(1));
  assign rd_en = reading_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= PS_IDLE;
      step_q    <= '0;
      reading_q <= 1'b0;
      reads_q   <= '0;
    end else if (clear_i) begin
      state_q   <= PS_IDLE;
      step_q    <= '0;
      reading_q <= 1'b0;
      reads_q   <= '0;
    end else begin
      step_q <= step_q + 5'd1;
      unique case (state_q)
        PS_IDLE: begin
          step_q <= '0;
          if (start_i) begin
            state_q <= PS_LEAD;
          end
        end
        // The window fills while the weights are formed, so the first
        // point meets them as the lead ends
        PS_LEAD: begin
          if (step_q == '0) begin
            reading_q <= 1'b1;
            reads_q   <= '0;
          end
          if (step_q == 5'(LEAD - 1)) begin
            state_q <= PS_RUN;
          end
        end
        PS_RUN: begin
          if (last_read) begin
            state_q <= PS_DRAIN;
          end
        end
        PS_DRAIN: begin
          step_q <= '0;
          if (drained) begin
            state_q <= PS_STEP;
          end
        end
        PS_STEP: begin
          if (step_done) begin
            state_q <= PS_DONE;
          end
        end
        // The next pass may start in the cycle its result is taken
        PS_DONE: begin
          step_q  <= '0;
          state_q <= start_i ? PS_LEAD : PS_IDLE;
        end
        default: begin
          state_q <= PS_IDLE;
        end
      endcase
      if (reading_q) begin
        reads_q <= reads_q + ADDR_W'(1);
        if (last_read) begin
          reading_q <= 1'b0;
        end
      end
    end
  end

  logic accept;

  assign accept = (state_q inside {PS_IDLE, PS_DONE}) && start_i;

  always_ff @(posedge clk_i) begin
    if (accept) begin
      uw_q   <= uw_i;
      set_q  <= set_i;
      pre_q  <= pre_i;
      tau_q  <= tau_i;
      base_q <= 3'(tau_i >>> MU_W);
      mu_q   <= tau_i[MU_W-1:0];
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == PS_LEAD && step_q == '0) begin
      rd_addr_q <= ADDR_W'(signed'(base_q) + signed'({1'b0, FIRST_POINT}));
    end else if (reading_q) begin
      rd_addr_q <= rd_addr_q + ADDR_W'(1);
    end
  end

  assign done_o = (state_q == PS_DONE);

  // ==========================================================================
  // Farrow weights of the window
  // ==========================================================================

  // The four weights are cubics in u = mu - 1/2 with the constants of
  // pbd_estim_farrow, evaluated once per pass because mu holds for the pass
  localparam logic signed [6:0] INNER[4] = '{7'sd18, 7'sd35, -7'sd11, -7'sd21};
  localparam logic signed [6:0] OUTER[4] = '{-7'sd3, -7'sd2, 7'sd12, 7'sd8};

  logic signed [MU_W:0] u_q;
  logic signed [MU_W:0] u2_q;
  logic signed [MU_W:0] u3_q;
  logic signed [  22:0] inner_term_q [4];
  logic signed [  22:0] outer_term_q [4];
  logic signed [  23:0] inner_even_q;
  logic signed [  23:0] inner_odd_q;
  logic signed [  23:0] outer_even_q;
  logic signed [  23:0] outer_odd_q;
  weight_t              weight_q     [4];

  always_ff @(posedge clk_i) begin
    if (state_q == PS_LEAD) begin
      unique case (step_q)
        5'd0: u_q <= signed'({1'b0, mu_q}) - (MU_W + 1)'(1 << (MU_W - 1));
        5'd1: u2_q <= (MU_W + 1)'((2 * MU_W + 2)'(u_q) * (2 * MU_W + 2)'(u_q) >>> MU_W);
        5'd2: u3_q <= (MU_W + 1)'((2 * MU_W + 2)'(u2_q) * (2 * MU_W + 2)'(u_q) >>> MU_W);
        5'd3: begin
          inner_term_q[0] <= 23'(INNER[0]) <<< MU_W;
          outer_term_q[0] <= 23'(OUTER[0]) <<< MU_W;
          inner_term_q[1] <= 23'(u_q) * 23'(INNER[1]);
          outer_term_q[1] <= 23'(u_q) * 23'(OUTER[1]);
          inner_term_q[2] <= 23'(u2_q) * 23'(INNER[2]);
          outer_term_q[2] <= 23'(u2_q) * 23'(OUTER[2]);
          inner_term_q[3] <= 23'(u3_q) * 23'(INNER[3]);
          outer_term_q[3] <= 23'(u3_q) * 23'(OUTER[3]);
        end
        5'd4: begin
          inner_even_q <= 24'(inner_term_q[0]) + 24'(inner_term_q[2]);
          inner_odd_q  <= 24'(inner_term_q[1]) + 24'(inner_term_q[3]);
          outer_even_q <= 24'(outer_term_q[0]) + 24'(outer_term_q[2]);
          outer_odd_q  <= 24'(outer_term_q[1]) + 24'(outer_term_q[3]);
        end
        5'd5: begin
          weight_q[0] <= W_W'((outer_even_q - outer_odd_q) >>> 5);
          weight_q[1] <= W_W'((inner_even_q - inner_odd_q) >>> 5);
          weight_q[2] <= W_W'((inner_even_q + inner_odd_q) >>> 5);
          weight_q[3] <= W_W'((outer_even_q + outer_odd_q) >>> 5);
        end
        default: begin
        end
      endcase
    end
  end

  // ==========================================================================
  // Known symbols around the point
  // ==========================================================================

  // Entry i holds known symbol c - REACH + i for the point's centre symbol
  // c = h / 2 rounded down, with a flag for symbols inside the sequence. The
  // symbols of the first point are loaded at the start, and every odd point
  // shifts in one more.
  localparam int unsigned FIRST_KNOWN = int'(FIRST_POINT) / 2 + REACH + 1;

  logic        [ ADDR_W-1:0] length;
  logic signed [   ADDR_W:0] next_symbol_q;
  logic        [        1:0] next_bits;
  logic                      next_inside;
  logic        [        1:0] known_q       [KNOWN_N];
  logic        [KNOWN_N-1:0] known_in_q;
  logic                      known_shift;
  logic                      point_valid;
  logic        [ ADDR_W-1:0] point_q;

  assign length = uw_q ? ADDR_W'(UW_LEN) : ADDR_W'(32 * (int'(pre_q) + 1));
  assign next_inside = !next_symbol_q[ADDR_W] && (next_symbol_q[ADDR_W-1:0] < length);

  always_comb begin
    next_bits = '0;
    if (next_inside) begin
      if (uw_q) begin
        next_bits = {UW_BITS[{next_symbol_q[3:0], 1'b1}], UW_BITS[{next_symbol_q[3:0], 1'b0}]};
      end else begin
        next_bits = {
          PREAMBLE_BITS[{next_symbol_q[6:0], 1'b1}], PREAMBLE_BITS[{next_symbol_q[6:0], 1'b0}]
        };
      end
    end
  end

  assign known_shift = point_valid && point_q[0];

  // Symbols 0 to FIRST_KNOWN - 1 fill the top of the window of the first
  // point, and the entries below them lie before the sequence
  always_ff @(posedge clk_i) begin
    if (accept) begin
      next_symbol_q <= (ADDR_W + 1)'(FIRST_KNOWN);
    end else if (known_shift) begin
      next_symbol_q <= next_symbol_q + (ADDR_W + 1)'(1);
    end
    if (accept) begin
      for (int i = 0; i < KNOWN_N; i++) begin
        known_q[i] <= '0;
        if (i >= KNOWN_N - FIRST_KNOWN) begin
          known_q[i] <= uw_i ? {UW_BITS[2*(i-KNOWN_N+FIRST_KNOWN)+1], UW_BITS[2*(i-KNOWN_N+FIRST_KNOWN)]}
                             : {PREAMBLE_BITS[2*(i-KNOWN_N+FIRST_KNOWN)+1],
                                PREAMBLE_BITS[2*(i-KNOWN_N+FIRST_KNOWN)]};
        end
      end
      known_in_q <= KNOWN_N'({FIRST_KNOWN{1'b1}}) << (KNOWN_N - FIRST_KNOWN);
    end else if (known_shift) begin
      for (int i = 0; i < KNOWN_N - 1; i++) begin
        known_q[i] <= known_q[i+1];
      end
      known_q[KNOWN_N-1] <= next_bits;
      known_in_q         <= {next_inside, known_in_q[KNOWN_N-1:1]};
    end
  end

  // ==========================================================================
  // Interpolated points
  // ==========================================================================

  // The window takes one stored sample a cycle, and from the fourth read on
  // every sample completes the window of the next point
  logic               data_valid_q;
  logic  [ADDR_W-1:0] data_count_q;
  word_t              win_x_q      [4];
  word_t              win_y_q      [4];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_valid_q <= 1'b0;
    end else begin
      data_valid_q <= rd_en && !clear_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      data_count_q <= '0;
    end else if (data_valid_q) begin
      data_count_q <= data_count_q + ADDR_W'(1);
    end
    if (data_valid_q) begin
      for (int m = 0; m < 3; m++) begin
        win_x_q[m] <= win_x_q[m+1];
        win_y_q[m] <= win_y_q[m+1];
      end
      win_x_q[3] <= word_t'(rd_data[CW-1:0]);
      win_y_q[3] <= word_t'(rd_data[2*CW-1:CW]);
    end
  end

  // The point is valid in the cycle after its last sample joins the window
  logic point_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      point_valid_q <= 1'b0;
    end else begin
      point_valid_q <= data_valid_q && (data_count_q >= ADDR_W'(3)) && !clear_i;
    end
  end

  assign point_valid = point_valid_q;

  always_ff @(posedge clk_i) begin
    if (state_q == PS_LEAD) begin
      point_q <= FIRST_POINT;
    end else if (point_valid) begin
      point_q <= point_q + ADDR_W'(1);
    end
  end

  // Derivative weights of the point from the pulse slopes of the set. The
  // bias, turn and gain entries belong to pbd_estim_step.
  logic signed [15:0] on_tap   [REACH];
  logic signed [15:0] mid_tap  [REACH];
  logic               mid_used;

  pbd_estim_slope u_slope (
      .set_i      (set_q),
      .uw_i       (uw_q),
      .pre_i      (pre_q),
      .index_i    ('0),
      /* verilator lint_off PINCONNECTEMPTY */
      .bias_low_o (),
      .bias_high_o(),
      .turn_low_o (),
      .turn_high_o(),
      .gain_o     (),
      /* verilator lint_on PINCONNECTEMPTY */
      .on_o       (on_tap),
      .mid_o      (mid_tap),
      .mid_used_o (mid_used)
  );

  // Entry i weighs known symbol c - REACH + i. On time the point lies
  // REACH - i symbols after it, and off time REACH - i + 1/2.
  logic signed [15:0] slope_weight[KNOWN_N];
  logic               on_time;
  logic               used;

  assign on_time = !point_q[0];
  assign used = on_time || (mid_used && (uw_q ? (point_q >= ADDR_W'(2 * MID_GUARD + 1))
                                              : (point_q + ADDR_W'(2 * MID_GUARD + 3) <= 2 * length)));

  always_comb begin
    for (int i = 0; i < KNOWN_N; i++) begin
      slope_weight[i] = '0;
      if (on_time) begin
        if (i < REACH) begin
          slope_weight[i] = on_tap[REACH-1-i];
        end else if (i > REACH) begin
          slope_weight[i] = -on_tap[i-REACH-1];
        end
      end else if (i > 0) begin
        if (i <= REACH) begin
          slope_weight[i] = mid_tap[REACH-i];
        end else begin
          slope_weight[i] = -mid_tap[i-REACH-1];
        end
      end
    end
  end

  // Slope sums in two stages, so that no more than four narrow adds chain
  slope_t slope_half_re_q[2];
  slope_t slope_half_im_q[2];
  slope_t slope_re_q;
  slope_t slope_im_q;

  function automatic slope_t signed_term(input slope_t weight, input logic bit_value,
                                         input logic present);
    if (!present) begin
      return '0;
    end
    return bit_value ? -weight : weight;
  endfunction

  always_ff @(posedge clk_i) begin
    for (int half = 0; half < 2; half++) begin
      slope_t sum_re;
      slope_t sum_im;
      sum_re = '0;
      sum_im = '0;
      for (int i = 4 * half; i < 4 * half + 4 + half; i++) begin
        sum_re = sum_re + signed_term(slope_t'(slope_weight[i]), known_q[i][0], known_in_q[i]);
        sum_im = sum_im + signed_term(slope_t'(slope_weight[i]), known_q[i][1], known_in_q[i]);
      end
      slope_half_re_q[half] <= sum_re;
      slope_half_im_q[half] <= sum_im;
    end
    slope_re_q <= slope_half_re_q[0] + slope_half_re_q[1];
    slope_im_q <= slope_half_im_q[0] + slope_half_im_q[1];
  end

  // Interpolation, one point a cycle: products, pair sums, point
  localparam int unsigned PROD_W = CW + W_W;

  logic signed [PROD_W-1:0] prod_x_q[4];
  logic signed [PROD_W-1:0] prod_y_q[4];
  logic signed [  PROD_W:0] pair_x_q[2];
  logic signed [  PROD_W:0] pair_y_q[2];
  z_t                       z_re_q;
  z_t                       z_im_q;

  always_ff @(posedge clk_i) begin
    for (int m = 0; m < 4; m++) begin
      prod_x_q[m] <= PROD_W'(win_x_q[m]) * PROD_W'(weight_q[m]);
      prod_y_q[m] <= PROD_W'(win_y_q[m]) * PROD_W'(weight_q[m]);
    end
    for (int pair = 0; pair < 2; pair++) begin
      pair_x_q[pair] <= (PROD_W + 1)'(prod_x_q[2*pair]) + (PROD_W + 1)'(prod_x_q[2*pair+1]);
      pair_y_q[pair] <= (PROD_W + 1)'(prod_y_q[2*pair]) + (PROD_W + 1)'(prod_y_q[2*pair+1]);
    end
    z_re_q <= Z_W'(((PROD_W + 2)'(pair_x_q[0]) + (PROD_W + 2)'(pair_x_q[1])) >>> (MU_W - 2));
    z_im_q <= Z_W'(((PROD_W + 2)'(pair_y_q[0]) + (PROD_W + 2)'(pair_y_q[1])) >>> (MU_W - 2));
  end

  // Flags and known symbol of the point along the three interpolation
  // stages. The slope sums take two of them.
  localparam int unsigned Z_STAGES = 3;

  logic [Z_STAGES-1:0] flow_valid_q;
  logic [Z_STAGES-1:0] flow_on_q;
  logic [Z_STAGES-1:0] flow_used_q;
  logic [         1:0] flow_bits_q  [Z_STAGES];
  logic                z_valid;
  logic                z_on;
  logic                z_used;
  logic [         1:0] z_bits;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flow_valid_q <= '0;
    end else begin
      flow_valid_q <= clear_i ? '0 : {flow_valid_q[Z_STAGES-2:0], point_valid};
    end
  end

  always_ff @(posedge clk_i) begin
    flow_on_q      <= {flow_on_q[Z_STAGES-2:0], on_time};
    flow_used_q    <= {flow_used_q[Z_STAGES-2:0], used};
    flow_bits_q[0] <= known_q[REACH];
    for (int stage = 1; stage < Z_STAGES; stage++) begin
      flow_bits_q[stage] <= flow_bits_q[stage-1];
    end
  end

  // The slope sums lag the point by one stage less than z
  slope_t slope_re_late_q;
  slope_t slope_im_late_q;

  always_ff @(posedge clk_i) begin
    slope_re_late_q <= slope_re_q;
    slope_im_late_q <= slope_im_q;
  end

  assign z_valid = flow_valid_q[Z_STAGES-1];
  assign z_on    = flow_on_q[Z_STAGES-1];
  assign z_used  = flow_used_q[Z_STAGES-1];
  assign z_bits  = flow_bits_q[Z_STAGES-1];

  // ==========================================================================
  // Correlations
  // ==========================================================================

  // C = sum of z conj(p) on time, D = sum of z conj(s') over the used points
  // and E = sum of |z|^2 on time. The signs of C and the products of D and E
  // take the first stage, their pair sums the second.
  localparam int unsigned DP_W = Z_W + SLOPE_W;
  localparam int unsigned EP_W = 2 * Z_W;

  logic                      term_valid_q;
  logic                      term_on_q;
  logic                      term_used_q;
  logic signed [    Z_W+1:0] c_part_q     [4];
  logic signed [   DP_W-1:0] d_prod_q     [4];
  logic        [   EP_W-1:0] e_prod_q     [2];
  logic                      sum_valid_q;
  logic                      sum_on_q;
  logic                      sum_used_q;
  logic signed [    Z_W+1:0] c_term_re_q;
  logic signed [    Z_W+1:0] c_term_im_q;
  logic signed [     DP_W:0] d_term_re_q;
  logic signed [     DP_W:0] d_term_im_q;
  logic        [     EP_W:0] e_term_q;
  logic signed [C_ACC_W-1:0] c_re_acc_q;
  logic signed [C_ACC_W-1:0] c_im_acc_q;
  logic signed [D_ACC_W-1:0] d_re_acc_q;
  logic signed [D_ACC_W-1:0] d_im_acc_q;
  logic        [E_ACC_W-1:0] e_acc_q;
  logic signed [    Z_W+1:0] re_by_i;
  logic signed [    Z_W+1:0] im_by_q;
  logic signed [    Z_W+1:0] im_by_i;
  logic signed [    Z_W+1:0] re_by_q;

  // z times the signs of the known symbol, whose 1 bits are negative
  assign re_by_i = z_bits[0] ? -(Z_W + 2)'(z_re_q) : (Z_W + 2)'(z_re_q);
  assign im_by_q = z_bits[1] ? -(Z_W + 2)'(z_im_q) : (Z_W + 2)'(z_im_q);
  assign im_by_i = z_bits[0] ? -(Z_W + 2)'(z_im_q) : (Z_W + 2)'(z_im_q);
  assign re_by_q = z_bits[1] ? -(Z_W + 2)'(z_re_q) : (Z_W + 2)'(z_re_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      term_valid_q <= 1'b0;
      sum_valid_q  <= 1'b0;
    end else begin
      term_valid_q <= z_valid && !clear_i;
      sum_valid_q  <= term_valid_q && !clear_i;
    end
  end

  always_ff @(posedge clk_i) begin
    term_on_q   <= z_on;
    term_used_q <= z_used;
    c_part_q[0] <= re_by_i;
    c_part_q[1] <= im_by_q;
    c_part_q[2] <= im_by_i;
    c_part_q[3] <= re_by_q;
    d_prod_q[0] <= DP_W'(z_re_q) * DP_W'(slope_re_late_q);
    d_prod_q[1] <= DP_W'(z_im_q) * DP_W'(slope_im_late_q);
    d_prod_q[2] <= DP_W'(z_im_q) * DP_W'(slope_re_late_q);
    d_prod_q[3] <= DP_W'(z_re_q) * DP_W'(slope_im_late_q);
    e_prod_q[0] <= EP_W'($unsigned(EP_W'(z_re_q) * EP_W'(z_re_q)));
    e_prod_q[1] <= EP_W'($unsigned(EP_W'(z_im_q) * EP_W'(z_im_q)));

    sum_on_q    <= term_on_q;
    sum_used_q  <= term_used_q;
    // z conj(p) for p = sr + j si: z_re sr + z_im si, z_im sr - z_re si
    c_term_re_q <= c_part_q[0] + c_part_q[1];
    c_term_im_q <= c_part_q[2] - c_part_q[3];
    d_term_re_q <= (DP_W + 1)'(d_prod_q[0]) + (DP_W + 1)'(d_prod_q[1]);
    d_term_im_q <= (DP_W + 1)'(d_prod_q[2]) - (DP_W + 1)'(d_prod_q[3]);
    e_term_q    <= (EP_W + 1)'(e_prod_q[0]) + (EP_W + 1)'(e_prod_q[1]);

    if (state_q == PS_LEAD) begin
      c_re_acc_q <= '0;
      c_im_acc_q <= '0;
      d_re_acc_q <= '0;
      d_im_acc_q <= '0;
      e_acc_q    <= '0;
    end else begin
      if (sum_valid_q && sum_on_q) begin
        c_re_acc_q <= c_re_acc_q + C_ACC_W'(c_term_re_q);
        c_im_acc_q <= c_im_acc_q + C_ACC_W'(c_term_im_q);
      end
      if (sum_valid_q && sum_used_q) begin
        d_re_acc_q <= d_re_acc_q + D_ACC_W'(d_term_re_q);
        d_im_acc_q <= d_im_acc_q + D_ACC_W'(d_term_im_q);
      end
      if (sum_valid_q && sum_on_q) begin
        e_acc_q <= e_acc_q + E_ACC_W'(e_term_q);
      end
    end
  end

  assign term_valid_o = sum_valid_q && sum_on_q;
  assign term_re_o = c_term_re_q;
  assign term_im_o = c_term_im_q;

  // The last point has left the accumulators once nothing is in flight
  assign drained = !reading_q && !data_valid_q && !point_valid && !(|flow_valid_q) && !term_valid_q
                   && !sum_valid_q;

  // ==========================================================================
  // Sums for the timing step
  // ==========================================================================

  // The sums are final once the drain ends
  assign step_start_o = (state_q == PS_DRAIN) && drained;
  assign step_done = step_done_i;
  assign uw_o = uw_q;
  assign set_o = set_q;
  assign pre_o = pre_q;
  assign tau_o = tau_q;
  assign c_re_o = c_re_acc_q;
  assign c_im_o = c_im_acc_q;
  assign d_re_o = d_re_acc_q;
  assign d_im_o = d_im_acc_q;
  assign e_o = e_acc_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `PBD_ASSERT(start_when_idle, start_i |-> state_q inside {PS_IDLE, PS_DONE})
  `PBD_ASSERT(no_store_clash, !(store_valid_i && rd_en))
  `PBD_ASSERT(base_in_range, state_q == PS_RUN |-> (base_q >= -3'sd2 && base_q <= 3'sd1))
  `PBD_ASSERT(read_in_store,
              rd_en |-> (32'(rd_addr_q) <= (uw_q ? 2 * UW_LEN + 2 : 2 * 32'(length))))
  `PBD_ASSERT_KNOWN(done_known, done_o)

endmodule
