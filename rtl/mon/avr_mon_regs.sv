`include "avr_assert.svh"

module avr_mon_regs
  import avr_pkg::*;
  import avr_mon_pkg::*;
#(
    parameter build_e BUILD = BUILD_LARGE
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                dp_rst_ni,
    input  reg_req_t                            reg_req_i,
    output reg_rsp_t                            reg_rsp_o,
    output mon_cfg_t                            cfg_o,
    output hist_index_t                         hist_index_o,
    output mon_cmd_t                            cmd_o,
    input  count_t                              disagree_i,
    input  count_t                              compared_i,
    input  fec_counts_t [lane_count(BUILD)-1:0] fec_i,
    input  count_t                              prbs_errors_i,
    input  count_t                              prbs_bits_i,
    input  logic                                prbs_locked_i,
    input  bin_count_t                          hist_count_i
);

  localparam int unsigned Lanes = lane_count(BUILD);

  // decode, the FEC registers of lane l sit at 0x920 + 0x10 l
  logic       fec_hit;
  logic [1:0] fec_field;
  logic       fec_lane;
  logic       hit;
  logic       read_only;

  assign fec_field = reg_req_i.addr[1:0];
  assign fec_lane = reg_req_i.addr[2];
  assign fec_hit   = (reg_req_i.addr[RegAddrWidth-1:3] == AddrFecBase[RegAddrWidth-1:3])
      && (32'(fec_lane) < Lanes);

  always_comb begin
    hit       = 1'b1;
    read_only = 1'b0;
    unique case (reg_req_i.addr)
      AddrMonCfg, AddrMonCmd, AddrHistIndex: begin
        read_only = 1'b0;
      end
      AddrMonStatus, AddrMonDisagree, AddrMonCompared, AddrPrbsErrors, AddrPrbsBits,
      AddrHistData: begin
        read_only = 1'b1;
      end
      default: begin
        hit       = fec_hit;
        read_only = fec_hit;
      end
    endcase
  end

  logic write_ok;
  logic command_write;

  assign write_ok      = reg_req_i.write && hit && !read_only;
  assign command_write = write_ok && (reg_req_i.addr == AddrMonCmd);

  // configuration, kept through the data-path reset
  mon_cfg_t    cfg_q;
  hist_index_t hist_index_q;
  mon_cmd_t    cmd_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q        <= '0;
      hist_index_q <= '0;
      cmd_q        <= '0;
    end else begin
      cmd_q <= '0;
      if (write_ok) begin
        unique case (reg_req_i.addr)
          AddrMonCfg: begin
            cfg_q <= mon_cfg_t'(merge_bytes(cfg_q, reg_req_i.wdata, reg_req_i.strb, MonCfgMask));
          end
          AddrMonCmd: begin
            if (reg_req_i.strb[0]) begin
              cmd_q <= mon_cmd_t'(reg_req_i.wdata[$bits(mon_cmd_t)-1:0]);
            end
          end
          AddrHistIndex: begin
            hist_index_q <= hist_index_t
                '(merge_bytes(32'(hist_index_q), reg_req_i.wdata, reg_req_i.strb, HistIndexMask));
          end
          default: begin
          end
        endcase
      end
    end
  end

  assign cfg_o        = cfg_q;
  assign hist_index_o = hist_index_q;
  assign cmd_o        = cmd_q;

  // snapshot registers, cleared by the data-path reset
  count_t                  disagree_q;
  count_t                  compared_q;
  fec_counts_t [Lanes-1:0] fec_q;
  count_t                  prbs_errors_q;
  count_t                  prbs_bits_q;

  always_ff @(posedge clk_i or negedge dp_rst_ni) begin
    if (!dp_rst_ni) begin
      disagree_q    <= '0;
      compared_q    <= '0;
      fec_q         <= '0;
      prbs_errors_q <= '0;
      prbs_bits_q   <= '0;
    end else if (cmd_q.snapshot) begin
      disagree_q    <= disagree_i;
      compared_q    <= compared_i;
      fec_q         <= fec_i;
      prbs_errors_q <= prbs_errors_i;
      prbs_bits_q   <= prbs_bits_i;
    end
  end

  // read data
  count_t fec_data;
  logic [31:0] read_data;

  always_comb begin
    fec_data = '0;
    for (int lane = 0; lane < Lanes; lane++) begin
      if (32'(fec_lane) == lane) begin
        unique case (fec_field)
          2'd0:    fec_data = fec_q[lane].codewords;
          2'd1:    fec_data = fec_q[lane].corrected;
          2'd2:    fec_data = fec_q[lane].uncorrectable;
          default: fec_data = fec_q[lane].bits;
        endcase
      end
    end
  end

  always_comb begin
    unique case (reg_req_i.addr)
      AddrMonCfg:      read_data = cfg_q;
      AddrMonStatus:   read_data = 32'(prbs_locked_i);
      AddrMonDisagree: read_data = disagree_q;
      AddrMonCompared: read_data = compared_q;
      AddrPrbsErrors:  read_data = prbs_errors_q;
      AddrPrbsBits:    read_data = prbs_bits_q;
      AddrHistIndex:   read_data = 32'(hist_index_q);
      AddrHistData:    read_data = 32'(hist_count_i);
      default:         read_data = fec_hit ? fec_data : '0;
    endcase
  end

  assign reg_rsp_o.hit   = hit;
  assign reg_rsp_o.error = hit && reg_req_i.write && read_only;
  assign reg_rsp_o.rdata = hit ? read_data : '0;

  // the window is only read or written in an access phase
  logic unused_request;

  assign unused_request = reg_req_i.read;

  `AVR_ASSERT(a_write_needs_hit, write_ok |-> hit)
  `AVR_ASSERT(a_one_request_kind, !(reg_req_i.read && reg_req_i.write))
  `AVR_ASSERT(a_command_after_write, (cmd_q != '0) |-> $past(command_write))
  `AVR_ASSERT_KNOWN(a_cfg_known, cfg_q)
  `AVR_COVER(c_read_only_write, hit && reg_req_i.write && read_only)
  `AVR_COVER(c_snapshot_and_clear, cmd_q.snapshot && cmd_q.clear)

endmodule
