`include "avr_assert.svh"

module avr_tc_regs
  import avr_pkg::*;
  import avr_tc_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  reg_req_t                 req_i,
    output reg_rsp_t                 rsp_o,
    output tc_cfg_t                  cfg_o,
    output logic     [GainWidth-1:0] gain_next_o
);

  // TC_CFG: enable in bit 0, gain in bits 15:8
  logic hit;
  logic gain_write;
  logic enable_write;

  assign hit          = req_i.addr == AddrTcCfg;
  assign enable_write = req_i.write && hit && req_i.strb[0];
  assign gain_write   = req_i.write && hit && req_i.strb[1];

  tc_cfg_t cfg_d;
  tc_cfg_t cfg_q;

  always_comb begin
    cfg_d = cfg_q;
    if (enable_write) begin
      cfg_d.enable = req_i.wdata[0];
    end
    if (gain_write) begin
      cfg_d.gain = req_i.wdata[15:8];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q.enable <= EnableReset;
      cfg_q.gain   <= GainReset;
    end else begin
      cfg_q <= cfg_d;
    end
  end

  always_comb begin
    rsp_o       = '0;
    rsp_o.hit   = hit;
    rsp_o.error = 1'b0;
    if (hit) begin
      rsp_o.rdata[0]    = cfg_q.enable;
      rsp_o.rdata[15:8] = cfg_q.gain;
    end
  end

  assign cfg_o       = cfg_q;
  assign gain_next_o = cfg_d.gain;

  `AVR_ASSERT_KNOWN(a_cfg_known, cfg_o)

endmodule
