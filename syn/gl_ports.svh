// Ports of tn_top for the gate-level testbenches, inputs idle

// Port widths
// Icarus cannot read the package, so the bus widths are typed in and the
// back-end record widths are taken from the netlist by the Makefile.
localparam int BAR_AW = 14;
localparam int APB_AW = 16;
localparam int RID_W = 6;
localparam int BID_W = 4;
localparam int HADDR_W = 64;
localparam int BADDR_W = 40;
localparam int DATA_W = 256;
localparam int STRB_W = DATA_W / 8;

logic clk_i = 1'b0;
logic rst_ni = 1'b0;
logic test_en_i = 1'b0;

// Inputs, all idle
logic s_axil_awvalid_i = 1'b0;
logic [BAR_AW-1:0] s_axil_awaddr_i = '0;
logic s_axil_wvalid_i = 1'b0;
logic [31:0] s_axil_wdata_i = '0;
logic [3:0] s_axil_wstrb_i = '0;
logic s_axil_bready_i = 1'b1;
logic s_axil_arvalid_i = 1'b0;
logic [BAR_AW-1:0] s_axil_araddr_i = '0;
logic s_axil_rready_i = 1'b1;
logic m_host_awready_i = 1'b1;
logic m_host_wready_i = 1'b1;
logic m_host_bvalid_i = 1'b0;
logic [RID_W-1:0] m_host_bid_i = '0;
logic [1:0] m_host_bresp_i = '0;
logic m_host_arready_i = 1'b1;
logic m_host_rvalid_i = 1'b0;
logic [RID_W-1:0] m_host_rid_i = '0;
logic [DATA_W-1:0] m_host_rdata_i = '0;
logic [1:0] m_host_rresp_i = '0;
logic m_host_rlast_i = 1'b0;
logic m_host_ruser_i = 1'b0;
logic msix_en_i = 1'b0;
logic msix_fmask_i = 1'b0;
logic flr_req_i = 1'b0;
logic be_desc_ready_i = 1'b1;
logic be_rsp_valid_i = 1'b0;
logic [`BE_RSP_MSB:0] be_rsp_i = '0;
logic be_cancel_ready_i = 1'b1;
logic m_buf_awready_i = 1'b1;
logic m_buf_wready_i = 1'b1;
logic m_buf_bvalid_i = 1'b0;
logic [BID_W-1:0] m_buf_bid_i = '0;
logic [1:0] m_buf_bresp_i = '0;
logic m_buf_arready_i = 1'b1;
logic m_buf_rvalid_i = 1'b0;
logic [BID_W-1:0] m_buf_rid_i = '0;
logic [DATA_W-1:0] m_buf_rdata_i = '0;
logic [1:0] m_buf_rresp_i = '0;
logic m_buf_rlast_i = 1'b0;
logic apb_psel_i = 1'b0;
logic apb_penable_i = 1'b0;
logic apb_pwrite_i = 1'b0;
logic [APB_AW-1:0] apb_paddr_i = '0;
logic [31:0] apb_pwdata_i = '0;
logic [3:0] apb_pstrb_i = '0;
logic qreqn_i = 1'b1;

// Control outputs
logic s_axil_awready_o;
logic s_axil_wready_o;
logic s_axil_bvalid_o;
logic s_axil_arready_o;
logic s_axil_rvalid_o;
logic m_host_awvalid_o;
logic m_host_wvalid_o;
logic m_host_bready_o;
logic m_host_arvalid_o;
logic m_host_rready_o;
logic flr_done_o;
logic be_desc_valid_o;
logic be_rsp_ready_o;
logic be_cancel_valid_o;
logic m_buf_awvalid_o;
logic m_buf_wvalid_o;
logic m_buf_bready_o;
logic m_buf_arvalid_o;
logic m_buf_rready_o;
logic apb_pready_o;
logic fw_irq_o;
logic qacceptn_o;
logic qdeny_o;
logic qactive_o;
logic aspm_idle_o;

// Data outputs
logic [1:0] s_axil_bresp_o;
logic [31:0] s_axil_rdata_o;
logic [1:0] s_axil_rresp_o;
logic [RID_W-1:0] m_host_awid_o;
logic [HADDR_W-1:0] m_host_awaddr_o;
logic [7:0] m_host_awlen_o;
logic [2:0] m_host_awsize_o;
logic [1:0] m_host_awburst_o;
logic [DATA_W-1:0] m_host_wdata_o;
logic [STRB_W-1:0] m_host_wstrb_o;
logic m_host_wlast_o;
logic [RID_W-1:0] m_host_arid_o;
logic [HADDR_W-1:0] m_host_araddr_o;
logic [7:0] m_host_arlen_o;
logic [2:0] m_host_arsize_o;
logic [1:0] m_host_arburst_o;
logic [`BE_DESC_MSB:0] be_desc_o;
logic [`BE_CANCEL_MSB:0] be_cancel_o;
logic [BID_W-1:0] m_buf_awid_o;
logic [BADDR_W-1:0] m_buf_awaddr_o;
logic [7:0] m_buf_awlen_o;
logic [2:0] m_buf_awsize_o;
logic [1:0] m_buf_awburst_o;
logic [DATA_W-1:0] m_buf_wdata_o;
logic [STRB_W-1:0] m_buf_wstrb_o;
logic m_buf_wlast_o;
logic [BID_W-1:0] m_buf_arid_o;
logic [BADDR_W-1:0] m_buf_araddr_o;
logic [7:0] m_buf_arlen_o;
logic [2:0] m_buf_arsize_o;
logic [1:0] m_buf_arburst_o;
logic [31:0] apb_prdata_o;
logic apb_pslverr_o;
