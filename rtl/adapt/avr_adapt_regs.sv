`include "avr_assert.svh"

module avr_adapt_regs
  import avr_pkg::*;
  import avr_adapt_pkg::*;
#(
    parameter build_e BUILD = BUILD_LARGE
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic                                 dp_rst_ni,
    input  reg_req_t                             reg_req_i,
    output reg_rsp_t                             reg_rsp_o,
    input  logic                                 auto_mode_i,
    input  adapt_groups_t                        run_i,
    input  logic                                 start_load_i,
    input  adapt_groups_t                        update_write_i,
    input  values_t                              update_values_i,
    input  logic                                 outer_ok_i,
    input  logic                                 offset_ok_i,
    input  logic                                 gain_ok_i,
    input  logic          [UpdateCountWidth-1:0] update_count_i,
    output values_t                              values_o,
    output adapt_groups_t                        active_o,
    output logic                                 load_taps_o,
    output steps_t                               steps_o,
    output ratio_t                               ratio_o,
    output threshold_t                           threshold_o,
    output logic          [                 3:0] decim_log2_o,
    output coef_t         [         MaxTaps-1:0] start_taps_o
);

  localparam int unsigned SubAdcs = sub_adc_count(BUILD);
  localparam int unsigned Taps = ffe_tap_count(BUILD);
  localparam int unsigned MainTap = PreTaps;
  localparam logic [TrimOffsetWidth-1:0] TrimFracHalfOffset = '0;
  localparam logic [TrimFracBits-1:0] TrimFracHalf = TrimFracBits'(1 << (TrimFracBits - 1));
  localparam logic [31:0] TrimReset = {7'd0, TrimGainUnity, 16'd0};

  typedef logic [RegAddrWidth-1:0] addr_t;

  // control registers
  adapt_groups_t                        manual_q;
  adapt_groups_t                        freeze_q;
  steps_t                               steps_q;
  logic          [           3:0]       decim_log2_q;
  ratio_t                               ratio_q;
  threshold_t                           threshold_q;
  logic          [          15:0]       start_target_q;
  logic          [          31:0]       start_levels_q;
  coef_t         [   MaxTaps-1:0]       start_tap_q;
  logic          [MaxSubAdcs-1:0][31:0] start_trim_q;
  slope_tap_t    [ SlopeTaps-1:0]       start_slope_q;

  // ownership
  adapt_groups_t                        owned;
  adapt_groups_t                        load;

  assign owned       = (auto_mode_i ? adapt_groups_t'('1) : manual_q) & ~freeze_q;
  assign load        = start_load_i ? ~freeze_q : adapt_groups_t'('0);
  assign active_o    = owned & run_i;
  assign load_taps_o = load.taps;

  // decode
  addr_t                       addr;
  logic  [                4:0] index;
  logic  [SlopeIndexWidth-1:0] slope_index;
  logic                        trim_hit;
  logic                        start_tap_hit;
  logic                        start_trim_hit;
  logic                        target_hit;
  logic                        levels_hit;
  logic                        slope_hit;
  logic                        start_slope_hit;
  logic                        hit;
  logic                        read_only;
  logic                        write;
  logic                        refused;
  logic                        write_ok;

  assign addr = reg_req_i.addr;
  assign index = addr[4:0];
  assign slope_index = addr[SlopeIndexWidth-1:0];
  assign trim_hit = (addr[9:5] == AddrTrimBase[9:5]) && (32'(index) < SubAdcs);
  assign start_tap_hit = (addr[9:5] == AddrStartTapBase[9:5]) && (32'(index) < Taps);
  assign start_trim_hit = (addr[9:5] == AddrStartTrimBase[9:5]) && (32'(index) < SubAdcs);
  assign target_hit = (addr == AddrDetTarget);
  assign levels_hit = (addr == AddrDetLevels);

  // slope arrays sit on 16-word boundaries
  assign slope_hit = (addr[9:SlopeIndexWidth] == AddrSlopeBase[9:SlopeIndexWidth])
      && (32'(addr[SlopeIndexWidth-1:0]) < SlopeTaps);
  assign start_slope_hit = (addr[9:SlopeIndexWidth] == AddrStartSlopeBase[9:SlopeIndexWidth])
      && (32'(addr[SlopeIndexWidth-1:0]) < SlopeTaps);

  always_comb begin
    unique case (addr)
      AddrDetTarget, AddrDetLevels, AddrAdaptCtrl, AddrAdaptStep, AddrAdaptCfg, AddrAdaptStatus,
      AddrStartTarget, AddrStartLevels: begin
        hit = 1'b1;
      end
      default: begin
        hit = trim_hit || start_tap_hit || start_trim_hit || slope_hit || start_slope_hit;
      end
    endcase
  end

  assign read_only = (addr == AddrAdaptStatus);
  assign write     = reg_req_i.write && hit;

  // 128 |h1| <= ratio |h0|
  function automatic logic ratio_ok(logic [15:0] target, ratio_t ratio);
    logic signed [ValueWidth:0] h0;
    logic signed [ValueWidth:0] h1;
    logic [ValueWidth:0] h0_magnitude;
    logic [ValueWidth:0] h1_magnitude;
    h0 = (ValueWidth + 1)'($signed(target[7:0]));
    h1 = (ValueWidth + 1)'($signed(target[15:8]));
    h0_magnitude = h0[ValueWidth] ? (ValueWidth + 1)'(-h0) : (ValueWidth + 1)'(h0);
    h1_magnitude = h1[ValueWidth] ? (ValueWidth + 1)'(-h1) : (ValueWidth + 1)'(h1);
    return (17'(h1_magnitude) << RatioFracBits) <= 17'(ratio) * 17'(h0_magnitude);
  endfunction

  // current register views of the values
  logic [31:0] target_value;
  logic [31:0] levels_value;
  logic [MaxSubAdcs-1:0][31:0] trim_value;
  logic [SlopeTaps-1:0][31:0] slope_value;

  always_comb begin
    target_value = {
      16'd0, values_o.h1[AccWidth-1-:ValueWidth], values_o.h0[AccWidth-1-:ValueWidth]
    };
    for (int level = 0; level < 4; level++) begin
      levels_value[8*level+:8] = values_o.level[level][AccWidth-1-:ValueWidth];
    end
    for (int sub_adc = 0; sub_adc < MaxSubAdcs; sub_adc++) begin
      trim_value[sub_adc] = {
        7'd0,
        values_o.gain[sub_adc][GainAccWidth-1-:TrimGainWidth],
        8'd0,
        values_o.offset[sub_adc][OffsetAccWidth-1-:TrimOffsetWidth]
      };
    end
    for (int tap = 0; tap < SlopeTaps; tap++) begin
      slope_value[tap] = {24'd0, values_o.slope[tap][AccWidth-1-:ValueWidth]};
    end
  end

  logic [31:0] merged_value;
  logic [31:0] current_value;

  always_comb begin
    current_value = '0;
    if (target_hit) begin
      current_value = target_value;
    end else if (levels_hit) begin
      current_value = levels_value;
    end else if (trim_hit) begin
      current_value = trim_value[index];
    end else if (slope_hit) begin
      current_value = slope_value[slope_index];
    end else if (addr == AddrStartTarget) begin
      current_value = {16'd0, start_target_q};
    end
  end

  assign merged_value = merge_bytes(current_value, reg_req_i.wdata, reg_req_i.strb);

  // ratio checks of both target registers, so the address decode only selects
  logic [31:0] target_base;
  logic [15:0] target_merged;
  logic [15:0] start_merged;
  logic        target_ratio_ok_q;
  logic        start_ratio_ok_q;

  // The checks are registered, so a write uses the check of the cycle before its access phase,
  // whose address, data and strobes APB holds. A load in that cycle is taken into the base, and
  // nothing else changes an unowned target or RATIO between the two cycles.
  assign target_base   = load.estimates ? {16'd0, start_target_q} : target_value;
  assign target_merged = 16'(merge_bytes(target_base, reg_req_i.wdata, reg_req_i.strb));
  assign start_merged  = 16'(merge_bytes({16'd0, start_target_q}, reg_req_i.wdata, reg_req_i.strb));

  // not reset, so a transfer held through the hardware reset finds the check of its last cycle
  always_ff @(posedge clk_i) begin
    target_ratio_ok_q <= ratio_ok(target_merged, ratio_q);
    start_ratio_ok_q  <= ratio_ok(start_merged, ratio_q);
  end

  // refusals
  always_comb begin
    refused = read_only;
    if (trim_hit) begin
      refused = owned.trims || load.trims;
    end else if (target_hit) begin
      refused = owned.estimates || load.estimates || !target_ratio_ok_q;
    end else if (levels_hit) begin
      refused = owned.levels || load.levels;
    end else if (slope_hit) begin
      refused = owned.slopes || load.slopes;
    end else if (addr == AddrStartTarget) begin
      refused = !start_ratio_ok_q;
    end
  end

  assign write_ok = write && !refused;

  // control and start registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      manual_q               <= '0;
      freeze_q               <= '0;
      steps_q                <= StepsReset;
      decim_log2_q           <= DecimReset;
      ratio_q                <= RatioReset;
      threshold_q            <= SlopeThresholdReset;
      start_target_q         <= StartTargetReset;
      start_levels_q         <= LevelsReset;
      start_tap_q            <= '0;
      start_tap_q[MainTap-1] <= StartPreTapReset;
      start_tap_q[MainTap]   <= coef_t'(1 << CoefFracBits);
      start_tap_q[MainTap+1] <= StartPostTapReset;
      start_trim_q           <= {MaxSubAdcs{TrimReset}};
      start_slope_q          <= SlopeReset;
    end else if (write_ok) begin
      unique case (addr)
        AddrAdaptCtrl: begin
          if (reg_req_i.strb[0]) begin
            manual_q <= adapt_groups_t'(reg_req_i.wdata[4:0]);
          end
          if (reg_req_i.strb[1]) begin
            freeze_q <= adapt_groups_t'(reg_req_i.wdata[12:8]);
          end
        end
        AddrAdaptStep: begin
          steps_q <= steps_t'(merge_bytes({8'd0, steps_q}, reg_req_i.wdata, reg_req_i.strb));
        end
        AddrAdaptCfg: begin
          if (reg_req_i.strb[0]) begin
            decim_log2_q <= reg_req_i.wdata[3:0];
          end
          if (reg_req_i.strb[1]) begin
            ratio_q <= ratio_t'(reg_req_i.wdata[15:8]);
          end
          if (reg_req_i.strb[2]) begin
            threshold_q <= threshold_t'(reg_req_i.wdata[23:16]);
          end
        end
        AddrStartTarget: start_target_q <= merged_value[15:0];
        AddrStartLevels: begin
          start_levels_q <= merge_bytes(start_levels_q, reg_req_i.wdata, reg_req_i.strb);
        end
        default: begin
          if (start_tap_hit) begin
            start_tap_q[index] <= coef_t
                '(merge_bytes(32'(unsigned'(start_tap_q[index])), reg_req_i.wdata, reg_req_i.strb));
          end
          if (start_trim_hit) begin
            start_trim_q[index] <=
                merge_bytes(start_trim_q[index], reg_req_i.wdata, reg_req_i.strb) & TrimMask;
          end
          if (start_slope_hit) begin
            start_slope_q[slope_index] <=
                slope_tap_t'(merge_bytes(32'(unsigned'(start_slope_q[slope_index])),
                                         reg_req_i.wdata, reg_req_i.strb));
          end
        end
      endcase
    end
  end

  // next value of every accumulator
  function automatic acc_t value_acc(logic [ValueWidth-1:0] value);
    return {value, FracHalf};
  endfunction

  values_t values_d;
  values_t values_q;
  values_t values_frac_reset;

  always_comb begin
    values_d = values_q;

    // estimates
    if (load.estimates) begin
      values_d.h0 = value_acc(start_target_q[7:0]);
      values_d.h1 = value_acc(start_target_q[15:8]);
    end else if (write_ok && target_hit) begin
      values_d.h0 = value_acc(merged_value[7:0]);
      values_d.h1 = value_acc(merged_value[15:8]);
    end else if (update_write_i.estimates) begin
      values_d.h0 = update_values_i.h0;
      values_d.h1 = update_values_i.h1;
    end

    // levels
    if (load.levels) begin
      for (int level = 0; level < 4; level++) begin
        values_d.level[level] = value_acc(start_levels_q[8*level+:8]);
      end
    end else if (write_ok && levels_hit) begin
      for (int level = 0; level < 4; level++) begin
        values_d.level[level] = value_acc(merged_value[8*level+:8]);
      end
    end else if (update_write_i.levels) begin
      values_d.level[1] = update_values_i.level[1];
      values_d.level[2] = update_values_i.level[2];
      if (outer_ok_i) begin
        values_d.level[0] = update_values_i.level[0];
        values_d.level[3] = update_values_i.level[3];
      end
    end

    // trims
    for (int sub_adc = 0; sub_adc < SubAdcs; sub_adc++) begin
      if (load.trims) begin
        values_d.offset[sub_adc] = {start_trim_q[sub_adc][7:0], TrimFracHalf};
        values_d.gain[sub_adc]   = {start_trim_q[sub_adc][24:16], TrimFracHalf};
      end else if (write_ok && trim_hit && (index == 5'(sub_adc))) begin
        values_d.offset[sub_adc] = {merged_value[7:0], TrimFracHalf};
        values_d.gain[sub_adc]   = {merged_value[24:16], TrimFracHalf};
      end else if (update_write_i.trims) begin
        if (offset_ok_i) begin
          values_d.offset[sub_adc] = update_values_i.offset[sub_adc];
        end
        if (gain_ok_i) begin
          values_d.gain[sub_adc] = update_values_i.gain[sub_adc];
        end
      end
    end

    // slope taps
    for (int tap = 0; tap < SlopeTaps; tap++) begin
      if (load.slopes) begin
        values_d.slope[tap] = value_acc(start_slope_q[tap]);
      end else if (write_ok && slope_hit && (slope_index == SlopeIndexWidth'(tap))) begin
        values_d.slope[tap] = value_acc(merged_value[7:0]);
      end else if (update_write_i.slopes) begin
        values_d.slope[tap] = update_values_i.slope[tap];
      end
    end
  end

  // integer parts on the hardware reset, fractions on the data-path reset as well
  values_t values_reset;
  values_t frac_mask;

  always_comb begin
    values_reset.h0 = value_acc(TargetReset[7:0]);
    values_reset.h1 = value_acc(TargetReset[15:8]);
    for (int level = 0; level < 4; level++) begin
      values_reset.level[level] = value_acc(LevelsReset[8*level+:8]);
    end
    for (int sub_adc = 0; sub_adc < MaxSubAdcs; sub_adc++) begin
      values_reset.offset[sub_adc] = {TrimFracHalfOffset, TrimFracHalf};
      values_reset.gain[sub_adc]   = {TrimGainUnity, TrimFracHalf};
    end
    for (int tap = 0; tap < SlopeTaps; tap++) begin
      values_reset.slope[tap] = value_acc(SlopeReset[tap]);
    end

    frac_mask.h0 = acc_t'((1 << FracBits) - 1);
    frac_mask.h1 = acc_t'((1 << FracBits) - 1);
    for (int level = 0; level < 4; level++) begin
      frac_mask.level[level] = acc_t'((1 << FracBits) - 1);
    end
    for (int sub_adc = 0; sub_adc < MaxSubAdcs; sub_adc++) begin
      frac_mask.offset[sub_adc] = offset_acc_t'((1 << TrimFracBits) - 1);
      frac_mask.gain[sub_adc]   = gain_acc_t'((1 << TrimFracBits) - 1);
    end
    for (int tap = 0; tap < SlopeTaps; tap++) begin
      frac_mask.slope[tap] = acc_t'((1 << FracBits) - 1);
    end

    values_frac_reset = values_reset & frac_mask;
  end

  values_t integer_q;
  values_t fraction_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      integer_q <= values_reset & ~frac_mask;
    end else begin
      integer_q <= values_d & ~frac_mask;
    end
  end

  always_ff @(posedge clk_i or negedge dp_rst_ni) begin
    if (!dp_rst_ni) begin
      fraction_q <= values_frac_reset;
    end else begin
      fraction_q <= values_d & frac_mask;
    end
  end

  assign values_q = integer_q | fraction_q;
  assign values_o = values_q;

  // read data
  logic [31:0] read_data;

  always_comb begin
    read_data = '0;
    unique case (addr)
      AddrDetTarget:   read_data = target_value;
      AddrDetLevels:   read_data = levels_value;
      AddrAdaptCtrl:   read_data = {19'd0, freeze_q, 3'd0, manual_q};
      AddrAdaptStep:   read_data = {8'd0, steps_q};
      AddrAdaptCfg:    read_data = {8'd0, threshold_q, ratio_q, 4'd0, decim_log2_q};
      AddrAdaptStatus: read_data = {update_count_i, 3'd0, active_o, 3'd0, owned};
      AddrStartTarget: read_data = {16'd0, start_target_q};
      AddrStartLevels: read_data = start_levels_q;
      default: begin
        if (trim_hit) begin
          read_data = trim_value[index];
        end else if (start_tap_hit) begin
          read_data = 32'(unsigned'(start_tap_q[index]));
        end else if (start_trim_hit) begin
          read_data = start_trim_q[index];
        end else if (slope_hit) begin
          read_data = slope_value[slope_index];
        end else if (start_slope_hit) begin
          read_data = 32'(unsigned'(start_slope_q[slope_index]));
        end
      end
    endcase
  end

  assign reg_rsp_o.hit   = hit;
  assign reg_rsp_o.error = write && refused;
  assign reg_rsp_o.rdata = (reg_req_i.read && hit) ? read_data : '0;

  assign steps_o         = steps_q;
  assign ratio_o         = ratio_q;
  assign threshold_o     = threshold_q;
  assign decim_log2_o    = decim_log2_q;
  assign start_taps_o    = start_tap_q;

  // the write port only reaches unowned values, so a write never meets an update
  `AVR_ASSERT(a_write_not_owned, write_ok && trim_hit |-> !update_write_i.trims)
  `AVR_ASSERT(a_target_write_not_owned, write_ok && target_hit |-> !update_write_i.estimates)
  `AVR_ASSERT(a_levels_write_not_owned, write_ok && levels_hit |-> !update_write_i.levels)
  `AVR_ASSERT(a_slope_write_not_owned, write_ok && slope_hit |-> !update_write_i.slopes)
  `AVR_ASSERT(a_slope_write_refused,
              write && slope_hit && (owned.slopes || load.slopes) |-> reg_rsp_o.error)
  `AVR_ASSERT(a_slope_write_lands, write_ok && slope_hit |=> slope_value[$past(slope_index)
                                   ] == {24'd0, $past(merged_value[7:0])})
  `AVR_ASSERT(a_slope_held,
              !load.slopes && !(write_ok && slope_hit) && !update_write_i.slopes |=> $stable
              (slope_value))
  `AVR_ASSERT(a_update_owned, (update_write_i & ~owned) == '0)
  `AVR_ASSERT(a_trim_write_refused,
              write && trim_hit && (owned.trims || load.trims) |-> reg_rsp_o.error)
  `AVR_ASSERT(a_target_write_refused,
              write && target_hit && (owned.estimates || load.estimates) |-> reg_rsp_o.error)
  `AVR_ASSERT(a_levels_write_refused,
              write && levels_hit && (owned.levels || load.levels) |-> reg_rsp_o.error)
  `AVR_ASSERT(a_target_write_lands, write_ok && target_hit |=> target_value[15:0] == $past
                                    (merged_value[15:0]))
  `AVR_ASSERT(a_levels_write_lands, write_ok && levels_hit |=> levels_value == $past(merged_value))
  `AVR_ASSERT(a_trim_write_lands, write_ok && trim_hit |=> trim_value[$past(index)] == ($past
                                  (merged_value) & 32'h01FF_00FF))
  `AVR_ASSERT(a_ratio_kept_by_writes, write_ok && target_hit |=> ratio_ok(target_value[15:0],
                                                                          $past(ratio_q)))
  `AVR_ASSERT(
      a_target_ratio_rule,
      write && target_hit && !owned.estimates && !load.estimates |-> reg_rsp_o.error == !ratio_ok(
      target_merged, ratio_q))
  `AVR_ASSERT(a_start_ratio_rule,
              write && (addr == AddrStartTarget) |-> reg_rsp_o.error == !ratio_ok(start_merged,
                                                                                  ratio_q))
  `AVR_ASSERT_KNOWN(a_rsp_known, reg_rsp_o)
  `AVR_ASSUME(a_target_write_held,
              reg_req_i.write && (target_hit || addr == AddrStartTarget) |-> $stable(addr)
              && $stable(reg_req_i.wdata) && $stable(reg_req_i.strb))
  `AVR_COVER(c_read_only_write, write && read_only)
  `AVR_COVER(c_trim_owned, write && trim_hit && owned.trims)
  `AVR_COVER(c_target_owned, write && target_hit && owned.estimates)
  `AVR_COVER(c_target_ratio,
             write && target_hit && !owned.estimates && !load.estimates && !target_ratio_ok_q)
  `AVR_COVER(c_levels_owned, write && levels_hit && owned.levels)
  `AVR_COVER(c_slope_owned, write && slope_hit && owned.slopes)
  `AVR_COVER(c_slope_load_meets_write, write && slope_hit && load.slopes && !owned.slopes)
  `AVR_COVER(c_start_ratio, write && (addr == AddrStartTarget) && !start_ratio_ok_q)

endmodule
