// Gate-level reset check of the synthesized tn_top from unknown state
`timescale 1ns / 1ps

module gl_reset_check;

  localparam int RESET_CYCLES = 16;
  localparam int CHECK_CYCLES = 200;

  `include "gl_ports.svh"

  tn_top u_dut (.*);

  always #1.04 clk_i = !clk_i;

  logic [24:0] control;
  logic [3:0] idle_bus_data;
  logic [4095:0] data;

  assign control = {
    s_axil_awready_o,
    s_axil_wready_o,
    s_axil_bvalid_o,
    s_axil_arready_o,
    s_axil_rvalid_o,
    m_host_awvalid_o,
    m_host_wvalid_o,
    m_host_bready_o,
    m_host_arvalid_o,
    m_host_rready_o,
    flr_done_o,
    be_desc_valid_o,
    be_rsp_ready_o,
    be_cancel_valid_o,
    m_buf_awvalid_o,
    m_buf_wvalid_o,
    m_buf_bready_o,
    m_buf_arvalid_o,
    m_buf_rready_o,
    apb_pready_o,
    fw_irq_o,
    qacceptn_o,
    qdeny_o,
    qactive_o,
    aspm_idle_o
  };

  assign data = 4096'({
    s_axil_bresp_o,
    s_axil_rdata_o,
    s_axil_rresp_o,
    m_host_awid_o,
    m_host_awaddr_o,
    m_host_awlen_o,
    m_host_awsize_o,
    m_host_awburst_o,
    m_host_wdata_o,
    m_host_wstrb_o,
    m_host_wlast_o,
    m_host_arid_o,
    m_host_araddr_o,
    m_host_arlen_o,
    m_host_arsize_o,
    m_host_arburst_o,
    be_desc_o,
    be_cancel_o,
    m_buf_awid_o,
    m_buf_awaddr_o,
    m_buf_awlen_o,
    m_buf_awsize_o,
    m_buf_awburst_o,
    m_buf_wdata_o,
    m_buf_wstrb_o,
    m_buf_wlast_o,
    m_buf_arid_o,
    m_buf_araddr_o,
    m_buf_arlen_o,
    m_buf_arsize_o,
    m_buf_arburst_o,
    apb_prdata_o,
    apb_pslverr_o
  });

  function automatic int count_unknown(input logic [4095:0] value);
    int count;
    count = 0;
    for (int bit_index = 0; bit_index < 4096; bit_index++) begin
      if (value[bit_index] !== 1'b0 && value[bit_index] !== 1'b1) begin
        count++;
      end
    end
    return count;
  endfunction

  // Flops with reset and clock-gate enables of the netlist, listed by the Makefile
  `include "gl_reset_cells.svh"

  int control_failures = 0;
  int data_unknown = 0;
  int cells_unknown = 0;

  initial begin
    repeat (RESET_CYCLES) @(posedge clk_i);
    @(negedge clk_i);
    rst_ni = 1'b1;

    for (int cycle = 0; cycle < CHECK_CYCLES; cycle++) begin
      @(negedge clk_i);
      if (^control === 1'bx) begin
        control_failures++;
        if (control_failures <= 10) begin
          $display("cycle %0d: control outputs %b", cycle, control);
        end
      end
      if (cycle == CHECK_CYCLES - 1) begin
        data_unknown = count_unknown(data);
        check_reset_cells(cells_unknown);
      end
    end

    $display("control outputs: %0d cycles of %0d with an unknown bit", control_failures,
             CHECK_CYCLES);
    $display("data outputs: %0d unknown bits after %0d cycles", data_unknown, CHECK_CYCLES);
    $display("flops with reset and clock-gate enables: %0d of %0d unknown after %0d cycles",
             cells_unknown, RESET_CELLS, CHECK_CYCLES);
    if (control_failures == 0 && cells_unknown == 0) begin
      $display("PASS gl_reset_check");
    end else begin
      $display("FAIL gl_reset_check");
    end
    $finish;
  end

endmodule
