/* ============================================================================
 * pbd_sram_ideal.lib : ideal SRAM ports for synthesis timing
 * ============================================================================ */

/* Zero setup, hold and clock-to-output on every port, and no pin load. The
 * slow-corner SG13G2 macros take 5.2 ns (2P 64x32) to 9.4 ns (1P 8192x32)
 * from clock to read data, which these cells leave out. */

library (pbd_sram_ideal) {
  delay_model               : table_lookup;
  time_unit                 : "1ns";
  voltage_unit              : "1V";
  current_unit              : "1mA";
  pulling_resistance_unit   : "1kohm";
  leakage_power_unit        : "1nW";
  capacitive_load_unit (1, pf);
  nom_process               : 1.0;
  nom_voltage               : 1.08;
  nom_temperature           : 125.0;
  input_threshold_pct_rise  : 50;
  input_threshold_pct_fall  : 50;
  output_threshold_pct_rise : 50;
  output_threshold_pct_fall : 50;
  slew_lower_threshold_pct_rise : 20;
  slew_lower_threshold_pct_fall : 20;
  slew_upper_threshold_pct_rise : 80;
  slew_upper_threshold_pct_fall : 80;

  type (addr_bus) {
    base_type : array;
    data_type : bit;
    bit_width : 16;
    bit_from  : 15;
    bit_to    : 0;
    downto    : true;
  }

  type (data_bus) {
    base_type : array;
    data_type : bit;
    bit_width : 4096;
    bit_from  : 4095;
    bit_to    : 0;
    downto    : true;
  }

  cell (pbd_sram_ideal_1r1w) {
    area : 0.0;
    dont_use : true;
    interface_timing : true;
    pin (clk_i) {
      direction : input;
      capacitance : 0.0;
      clock : true;
    }
    pin (rd_en_i) {
      direction : input;
      capacitance : 0.0;
      timing () {
        related_pin : "clk_i";
        timing_type : setup_rising;
        rise_constraint (scalar) { values ("0.0"); }
        fall_constraint (scalar) { values ("0.0"); }
      }
      timing () {
        related_pin : "clk_i";
        timing_type : hold_rising;
        rise_constraint (scalar) { values ("0.0"); }
        fall_constraint (scalar) { values ("0.0"); }
      }
    }
    bus (rd_addr_i) {
      bus_type : addr_bus;
      direction : input;
      capacitance : 0.0;
      timing () {
        related_pin : "clk_i";
        timing_type : setup_rising;
        rise_constraint (scalar) { values ("0.0"); }
        fall_constraint (scalar) { values ("0.0"); }
      }
      timing () {
        related_pin : "clk_i";
        timing_type : hold_rising;
        rise_constraint (scalar) { values ("0.0"); }
        fall_constraint (scalar) { values ("0.0"); }
      }
    }
    bus (rd_data_o) {
      bus_type : data_bus;
      direction : output;
      timing () {
        related_pin : "clk_i";
        timing_type : rising_edge;
        cell_rise (scalar) { values ("0.0"); }
        cell_fall (scalar) { values ("0.0"); }
        rise_transition (scalar) { values ("0.0"); }
        fall_transition (scalar) { values ("0.0"); }
      }
    }
    pin (wr_en_i) {
      direction : input;
      capacitance : 0.0;
      timing () {
        related_pin : "clk_i";
        timing_type : setup_rising;
        rise_constraint (scalar) { values ("0.0"); }
        fall_constraint (scalar) { values ("0.0"); }
      }
      timing () {
        related_pin : "clk_i";
        timing_type : hold_rising;
        rise_constraint (scalar) { values ("0.0"); }
        fall_constraint (scalar) { values ("0.0"); }
      }
    }
    bus (wr_addr_i) {
      bus_type : addr_bus;
      direction : input;
      capacitance : 0.0;
      timing () {
        related_pin : "clk_i";
        timing_type : setup_rising;
        rise_constraint (scalar) { values ("0.0"); }
        fall_constraint (scalar) { values ("0.0"); }
      }
      timing () {
        related_pin : "clk_i";
        timing_type : hold_rising;
        rise_constraint (scalar) { values ("0.0"); }
        fall_constraint (scalar) { values ("0.0"); }
      }
    }
    bus (wr_data_i) {
      bus_type : data_bus;
      direction : input;
      capacitance : 0.0;
      timing () {
        related_pin : "clk_i";
        timing_type : setup_rising;
        rise_constraint (scalar) { values ("0.0"); }
        fall_constraint (scalar) { values ("0.0"); }
      }
      timing () {
        related_pin : "clk_i";
        timing_type : hold_rising;
        rise_constraint (scalar) { values ("0.0"); }
        fall_constraint (scalar) { values ("0.0"); }
      }
    }
  }

  cell (pbd_sram_ideal_sp) {
    area : 0.0;
    dont_use : true;
    interface_timing : true;
    pin (clk_i) {
      direction : input;
      capacitance : 0.0;
      clock : true;
    }
    pin (en_i) {
      direction : input;
      capacitance : 0.0;
      timing () {
        related_pin : "clk_i";
        timing_type : setup_rising;
        rise_constraint (scalar) { values ("0.0"); }
        fall_constraint (scalar) { values ("0.0"); }
      }
      timing () {
        related_pin : "clk_i";
        timing_type : hold_rising;
        rise_constraint (scalar) { values ("0.0"); }
        fall_constraint (scalar) { values ("0.0"); }
      }
    }
    pin (we_i) {
      direction : input;
      capacitance : 0.0;
      timing () {
        related_pin : "clk_i";
        timing_type : setup_rising;
        rise_constraint (scalar) { values ("0.0"); }
        fall_constraint (scalar) { values ("0.0"); }
      }
      timing () {
        related_pin : "clk_i";
        timing_type : hold_rising;
        rise_constraint (scalar) { values ("0.0"); }
        fall_constraint (scalar) { values ("0.0"); }
      }
    }
    bus (addr_i) {
      bus_type : addr_bus;
      direction : input;
      capacitance : 0.0;
      timing () {
        related_pin : "clk_i";
        timing_type : setup_rising;
        rise_constraint (scalar) { values ("0.0"); }
        fall_constraint (scalar) { values ("0.0"); }
      }
      timing () {
        related_pin : "clk_i";
        timing_type : hold_rising;
        rise_constraint (scalar) { values ("0.0"); }
        fall_constraint (scalar) { values ("0.0"); }
      }
    }
    bus (wdata_i) {
      bus_type : data_bus;
      direction : input;
      capacitance : 0.0;
      timing () {
        related_pin : "clk_i";
        timing_type : setup_rising;
        rise_constraint (scalar) { values ("0.0"); }
        fall_constraint (scalar) { values ("0.0"); }
      }
      timing () {
        related_pin : "clk_i";
        timing_type : hold_rising;
        rise_constraint (scalar) { values ("0.0"); }
        fall_constraint (scalar) { values ("0.0"); }
      }
    }
    bus (rdata_o) {
      bus_type : data_bus;
      direction : output;
      timing () {
        related_pin : "clk_i";
        timing_type : rising_edge;
        cell_rise (scalar) { values ("0.0"); }
        cell_fall (scalar) { values ("0.0"); }
        rise_transition (scalar) { values ("0.0"); }
        fall_transition (scalar) { values ("0.0"); }
      }
    }
  }
}
