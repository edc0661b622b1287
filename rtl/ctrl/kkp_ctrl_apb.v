// ============================================================================
// kkp_ctrl_apb.v : APB4 slave and bridge to the channel clock
// ============================================================================

module kkp_ctrl_apb (
    // APB side
    input  wire        pclk,
    input  wire        presetn,
    /* verilator lint_off UNUSEDSIGNAL */  // byte address bits select no register
    input  wire [11:0] paddr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire        psel,
    /* verilator lint_off UNUSEDSIGNAL */  // the access leaves in the setup phase, so penable is not needed
    input  wire        penable,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire        pwrite,
    input  wire [31:0] pwdata,
    input  wire [ 3:0] pstrb,
    /* verilator lint_off UNUSEDSIGNAL */  // APB4 protection is accepted and ignored
    input  wire [ 2:0] pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [31:0] prdata,
    output wire        pready,
    output wire        pslverr,
    // Channel side
    input  wire        clk,
    input  wire        arst_n,
    input  wire        rst_n,
    output wire        reg_start,
    output wire [46:0] reg_req,
    input  wire        reg_done,
    input  wire [32:0] reg_rsp
);

  localparam [1:0] APB_IDLE = 2'd0;
  localparam [1:0] APB_WAIT = 2'd1;
  localparam [1:0] APB_DONE = 2'd2;

  wire        prst_n;
  reg  [ 1:0] state_q;
  reg         pready_q;
  reg         fail_q;
  reg  [31:0] rdata_q;
  wire        hs_vld;
  wire        hs_rdy;
  wire        hs_done;
  wire        hs_err;
  wire        hs_lost;
  wire [32:0] hs_rsp;
  wire        access_err;
  wire [46:0] request;

  kkp_rst_sync u_prst (
      .clk   (pclk),
      .arst_n(presetn),
      .rst_n (prst_n)
  );

  // Write, word address, data, strobes (none on a read)
  assign request = {pwrite, paddr[11:2], pwdata, pwrite ? pstrb : 4'h0};
  assign hs_vld  = psel && (state_q == APB_IDLE);

  kkp_cdc_hs #(
      .REQ_W(47),
      .RSP_W(33)
  ) u_hs (
      .src_clk   (pclk),
      .src_rst_n (prst_n),
      .src_vld   (hs_vld),
      .src_rdy   (hs_rdy),
      .src_data  (request),
      .src_done  (hs_done),
      .src_err   (hs_err),
      .src_rsp   (hs_rsp),
      .src_lost  (hs_lost),
      .dst_clk   (clk),
      .dst_arst_n(arst_n),
      .dst_rst_n (rst_n),
      .dst_start (reg_start),
      .dst_data  (reg_req),
      .dst_done  (reg_done),
      .dst_rsp   (reg_rsp)
  );

  // A clk reset between the completion and pready also fails the access
  assign access_err = hs_err || hs_lost || hs_rsp[32];

  always @(posedge pclk or negedge prst_n) begin
    if (!prst_n) begin
      state_q  <= APB_IDLE;
      pready_q <= 1'b0;
      fail_q   <= 1'b0;
      rdata_q  <= 32'd0;
    end else begin
      pready_q <= 1'b0;
      case (state_q)
        APB_IDLE: begin
          if (hs_vld && hs_rdy) begin
            state_q <= APB_WAIT;
          end
        end
        APB_WAIT: begin
          if (hs_done) begin
            state_q  <= APB_DONE;
            pready_q <= 1'b1;
            fail_q   <= access_err;
            rdata_q  <= hs_rsp[31:0];
          end
        end
        default: begin
          state_q <= APB_IDLE;
        end
      endcase
    end
  end

  // hs_lost rises asynchronously, so fail_q is the only register that samples
  // it, and pslverr and prdata are both formed from it to keep them in step.
  assign pslverr = pready && fail_q;
  assign prdata  = fail_q ? 32'd0 : rdata_q;

  // Ready is masked by the reset level, not only cleared at its edge, so it is
  // low during a reset that began with the synchronizer output already low.
  assign pready = pready_q && prst_n;

endmodule
