// Gate-level top-level test of the synthesized tn_top
`timescale 1ns / 1ps

// AXI4 memory slave with a fixed response latency
// Every process in this testbench drives its inputs at the falling edge
// and samples 0.1 ns later, so each handshake it records is the one the
// next rising edge will take. Writes outside the window are not stored but
// kept for inspection, because that is where MSI-X messages land.
module gl_axi_mem #(
    parameter int ADDR_W = 64,
    parameter int ID_W = 6,
    parameter logic [ADDR_W-1:0] BASE = '0,
    parameter int WORDS = 1024,
    parameter int LATENCY = 4
) (
    input logic clk_i,
    input logic awvalid_i,
    output logic awready_o,
    input logic [ID_W-1:0] awid_i,
    input logic [ADDR_W-1:0] awaddr_i,
    input logic [7:0] awlen_i,
    input logic wvalid_i,
    output logic wready_o,
    input logic [255:0] wdata_i,
    input logic [31:0] wstrb_i,
    input logic wlast_i,
    output logic bvalid_o,
    input logic bready_i,
    output logic [ID_W-1:0] bid_o,
    input logic arvalid_i,
    output logic arready_o,
    input logic [ID_W-1:0] arid_i,
    input logic [ADDR_W-1:0] araddr_i,
    input logic [7:0] arlen_i,
    output logic rvalid_o,
    input logic rready_i,
    output logic [ID_W-1:0] rid_o,
    output logic [255:0] rdata_o,
    output logic rlast_o
);

  localparam int QUEUE = 8;

  logic [255:0] mem[WORDS];
  int cycle = 0;
  int burst_errors = 0;
  int unknown_addresses = 0;
  int outside_reads = 0;
  int outside_writes = 0;
  logic [ADDR_W-1:0] outside_addr;
  logic [31:0] outside_data;

  // Write burst in progress
  logic write_busy = 1'b0;
  logic [ADDR_W-1:0] write_addr;
  logic [ID_W-1:0] write_id;
  logic [7:0] write_len;
  int write_beat;

  // Write responses
  logic [ID_W-1:0] b_id[QUEUE];
  int b_due[QUEUE];
  int b_head = 0;
  int b_count = 0;

  // Read bursts
  logic [ADDR_W-1:0] r_addr[QUEUE];
  logic [ID_W-1:0] r_id[QUEUE];
  logic [7:0] r_len[QUEUE];
  int r_due[QUEUE];
  int r_head = 0;
  int r_count = 0;
  int r_beat = 0;

  function automatic int word_index(input logic [ADDR_W-1:0] addr);
    if (addr < BASE || addr - BASE >= ADDR_W'(WORDS * 32)) return -1;
    return int'((addr - BASE) >> 5);
  endfunction

  function automatic logic [255:0] read_word(input logic [ADDR_W-1:0] addr);
    int index;
    if ($isunknown(addr)) begin
      unknown_addresses++;
      return 'x;
    end
    index = word_index(addr);
    if (index < 0) begin
      outside_reads++;
      return '0;
    end
    return mem[index];
  endfunction

  task automatic write_word(input logic [ADDR_W-1:0] addr, input logic [255:0] data,
                            input logic [31:0] strobe);
    int index;
    int lane;
    if ($isunknown(addr)) begin
      unknown_addresses++;
      return;
    end
    index = word_index(addr);
    if (index >= 0) begin
      for (int byte_index = 0; byte_index < 32; byte_index++) begin
        if (strobe[byte_index]) mem[index][8*byte_index+:8] = data[8*byte_index+:8];
      end
      return;
    end
    lane = 0;
    while (lane < 31 && !strobe[lane]) lane++;
    outside_writes++;
    outside_addr = addr + ADDR_W'(lane);
    outside_data = data[8*lane+:32];
  endtask

  initial begin
    for (int index = 0; index < WORDS; index++) mem[index] = '0;
    awready_o = 1'b0;
    wready_o = 1'b0;
    bvalid_o = 1'b0;
    bid_o = '0;
    arready_o = 1'b0;
    rvalid_o = 1'b0;
    rid_o = '0;
    rdata_o = '0;
    rlast_o = 1'b0;

    forever begin
      @(negedge clk_i);
      cycle++;

      // Drive
      awready_o = !write_busy && b_count < QUEUE;
      wready_o = write_busy;
      bvalid_o = b_count > 0 && b_due[b_head] <= cycle;
      bid_o = b_id[b_head];
      arready_o = r_count < QUEUE;
      rvalid_o = r_count > 0 && r_due[r_head] <= cycle;
      rid_o = r_id[r_head];
      rdata_o = rvalid_o ? read_word((r_addr[r_head] & ~ADDR_W'(31)) + ADDR_W'(32 * r_beat)) : '0;
      rlast_o = rvalid_o && r_beat == int'(r_len[r_head]);

      // Sample
      #0.1;
      if (awvalid_i && awready_o) begin
        write_busy = 1'b1;
        write_addr = awaddr_i & ~ADDR_W'(31);
        write_id = awid_i;
        write_len = awlen_i;
        write_beat = 0;
      end
      if (wvalid_i && wready_o) begin
        write_word(write_addr + ADDR_W'(32 * write_beat), wdata_i, wstrb_i);
        if (wlast_i != (write_beat == int'(write_len))) burst_errors++;
        write_beat++;
        if (wlast_i) begin
          b_id[(b_head+b_count)%QUEUE] = write_id;
          b_due[(b_head+b_count)%QUEUE] = cycle + LATENCY;
          b_count++;
          write_busy = 1'b0;
        end
      end
      if (bvalid_o && bready_i) begin
        b_head = (b_head + 1) % QUEUE;
        b_count--;
      end
      if (arvalid_i && arready_o) begin
        r_addr[(r_head+r_count)%QUEUE] = araddr_i;
        r_id[(r_head+r_count)%QUEUE] = arid_i;
        r_len[(r_head+r_count)%QUEUE] = arlen_i;
        r_due[(r_head+r_count)%QUEUE] = cycle + LATENCY;
        r_count++;
      end
      if (rvalid_o && rready_i) begin
        r_beat++;
        if (rlast_o) begin
          r_head = (r_head + 1) % QUEUE;
          r_count--;
          r_beat = 0;
        end
      end
    end
  end

endmodule

module gl_test;

  localparam int RESET_CYCLES = 16;
  localparam int WATCHDOG_CYCLES = 30000;
  localparam int CQE_WAIT_CYCLES = 3000;
  localparam int MSIX_WAIT_CYCLES = 500;

  // Host memory map
  localparam logic [63:0] HOST_BASE = 64'h0000_0008_0000_0000;
  localparam logic [63:0] ADMIN_SQ = HOST_BASE;
  localparam logic [63:0] ADMIN_CQ = HOST_BASE + 64'h1000;
  localparam logic [63:0] IO_SQ = HOST_BASE + 64'h2000;
  localparam logic [63:0] IO_CQ = HOST_BASE + 64'h3000;
  localparam logic [63:0] WRITE_PAGE = HOST_BASE + 64'h4000;
  localparam logic [63:0] READ_PAGE = HOST_BASE + 64'h5000;
  localparam logic [63:0] SGL_LIST = HOST_BASE + 64'h6000;
  localparam logic [63:0] SGL_PAGE = HOST_BASE + 64'h7000;
  localparam int HOST_WORDS = 8 * 128;
  localparam int QUEUE_SIZE = 8;
  localparam logic [63:0] MSIX_ADDR = 64'h0000_0000_FEE0_1004;
  localparam logic [31:0] MSIX_DATA = 32'h0000_4021;

  // Buffer and flash
  localparam logic [39:0] SLOT_BASE = 40'h20_0000_0000;
  localparam int SLOT_COUNT = 4;
  localparam logic [63:0] FLASH_LBA = 64'h1_0000_0100;
  localparam int FLASH_BLOCKS = 64;
  localparam logic [63:0] TEST_LBA = FLASH_LBA + 64'd8;
  localparam int TEST_BLOCKS = 8;

  `include "gl_ports.svh"

  // Peer outputs kept apart from the idle inputs of the port list
  logic host_awready, host_wready, host_bvalid, host_arready, host_rvalid, host_rlast;
  logic [RID_W-1:0] host_bid, host_rid;
  logic [DATA_W-1:0] host_rdata;
  logic buf_awready, buf_wready, buf_bvalid, buf_arready, buf_rvalid, buf_rlast;
  logic [BID_W-1:0] buf_bid, buf_rid;
  logic [DATA_W-1:0] buf_rdata;

  tn_top u_dut (
      .*,
      .m_host_awready_i(host_awready),
      .m_host_wready_i(host_wready),
      .m_host_bvalid_i(host_bvalid),
      .m_host_bid_i(host_bid),
      .m_host_arready_i(host_arready),
      .m_host_rvalid_i(host_rvalid),
      .m_host_rid_i(host_rid),
      .m_host_rdata_i(host_rdata),
      .m_host_rlast_i(host_rlast),
      .m_buf_awready_i(buf_awready),
      .m_buf_wready_i(buf_wready),
      .m_buf_bvalid_i(buf_bvalid),
      .m_buf_bid_i(buf_bid),
      .m_buf_arready_i(buf_arready),
      .m_buf_rvalid_i(buf_rvalid),
      .m_buf_rid_i(buf_rid),
      .m_buf_rdata_i(buf_rdata),
      .m_buf_rlast_i(buf_rlast)
  );

  gl_axi_mem #(
      .ADDR_W(HADDR_W),
      .ID_W(RID_W),
      .BASE(HOST_BASE),
      .WORDS(HOST_WORDS)
  ) u_host (
      .clk_i,
      .awvalid_i(m_host_awvalid_o),
      .awready_o(host_awready),
      .awid_i(m_host_awid_o),
      .awaddr_i(m_host_awaddr_o),
      .awlen_i(m_host_awlen_o),
      .wvalid_i(m_host_wvalid_o),
      .wready_o(host_wready),
      .wdata_i(m_host_wdata_o),
      .wstrb_i(m_host_wstrb_o),
      .wlast_i(m_host_wlast_o),
      .bvalid_o(host_bvalid),
      .bready_i(m_host_bready_o),
      .bid_o(host_bid),
      .arvalid_i(m_host_arvalid_o),
      .arready_o(host_arready),
      .arid_i(m_host_arid_o),
      .araddr_i(m_host_araddr_o),
      .arlen_i(m_host_arlen_o),
      .rvalid_o(host_rvalid),
      .rready_i(m_host_rready_o),
      .rid_o(host_rid),
      .rdata_o(host_rdata),
      .rlast_o(host_rlast)
  );

  gl_axi_mem #(
      .ADDR_W(BADDR_W),
      .ID_W(BID_W),
      .BASE(SLOT_BASE),
      .WORDS(SLOT_COUNT * 128)
  ) u_buf (
      .clk_i,
      .awvalid_i(m_buf_awvalid_o),
      .awready_o(buf_awready),
      .awid_i(m_buf_awid_o),
      .awaddr_i(m_buf_awaddr_o),
      .awlen_i(m_buf_awlen_o),
      .wvalid_i(m_buf_wvalid_o),
      .wready_o(buf_wready),
      .wdata_i(m_buf_wdata_o),
      .wstrb_i(m_buf_wstrb_o),
      .wlast_i(m_buf_wlast_o),
      .bvalid_o(buf_bvalid),
      .bready_i(m_buf_bready_o),
      .bid_o(buf_bid),
      .arvalid_i(m_buf_arvalid_o),
      .arready_o(buf_arready),
      .arid_i(m_buf_arid_o),
      .araddr_i(m_buf_araddr_o),
      .arlen_i(m_buf_arlen_o),
      .rvalid_o(buf_rvalid),
      .rready_i(m_buf_rready_o),
      .rid_o(buf_rid),
      .rdata_o(buf_rdata),
      .rlast_o(buf_rlast)
  );

  always #1.04 clk_i = !clk_i;

  int cycle = 0;
  always @(posedge clk_i) cycle++;

  task automatic fail(input string reason);
    $display("FAIL gl_test: %s", reason);
    $fflush();
    $finish;
  endtask

  // Watchdog, with a progress line because a gate-level cycle is slow
  initial begin
    for (int block = 0; block < WATCHDOG_CYCLES / 1000; block++) begin
      repeat (1000) @(posedge clk_i);
      $display("cycle %0d", cycle);
      $fflush();
    end
    fail($sformatf("time-out after %0d cycles", WATCHDOG_CYCLES));
  end

  // Firmware APB master
  task automatic apb_access(input logic write, input logic [15:0] addr, input logic [31:0] value,
                            output logic [31:0] rdata);
    logic done;
    logic error;
    @(negedge clk_i);
    apb_psel_i = 1'b1;
    apb_penable_i = 1'b0;
    apb_pwrite_i = write;
    apb_paddr_i = addr;
    apb_pwdata_i = value;
    apb_pstrb_i = 4'hf;
    @(negedge clk_i);
    apb_penable_i = 1'b1;
    done = 1'b0;
    while (!done) begin
      #0.1;
      if (apb_pready_o === 1'b1) begin
        done = 1'b1;
        rdata = apb_prdata_o;
        error = apb_pslverr_o;
      end
      @(negedge clk_i);
    end
    apb_psel_i = 1'b0;
    apb_penable_i = 1'b0;
    if (error !== 1'b0) fail($sformatf("APB access to %h ended with PSLVERR %b", addr, error));
  endtask

  task automatic apb_write(input logic [15:0] addr, input logic [31:0] value);
    logic [31:0] unused;
    apb_access(1'b1, addr, value, unused);
  endtask

  task automatic apb_read(input logic [15:0] addr, output logic [31:0] value);
    apb_access(1'b0, addr, 32'h0, value);
  endtask

  // Host AXI4-Lite master on BAR0
  task automatic bar_write(input logic [13:0] addr, input logic [31:0] value);
    logic address_taken;
    logic data_taken;
    logic response;
    @(negedge clk_i);
    s_axil_awvalid_i = 1'b1;
    s_axil_awaddr_i = addr;
    s_axil_wvalid_i = 1'b1;
    s_axil_wdata_i = value;
    s_axil_wstrb_i = 4'hf;
    address_taken = 1'b0;
    data_taken = 1'b0;
    while (!(address_taken && data_taken)) begin
      #0.1;
      if (s_axil_awvalid_i && s_axil_awready_o === 1'b1) address_taken = 1'b1;
      if (s_axil_wvalid_i && s_axil_wready_o === 1'b1) data_taken = 1'b1;
      @(negedge clk_i);
      if (address_taken) s_axil_awvalid_i = 1'b0;
      if (data_taken) s_axil_wvalid_i = 1'b0;
    end

    response = 1'b0;
    while (!response) begin
      #0.1;
      if (s_axil_bvalid_o === 1'b1) begin
        response = 1'b1;
        if (s_axil_bresp_o !== 2'b00) fail($sformatf("BAR0 write to %h got BRESP %b", addr, s_axil_bresp_o));
      end
      @(negedge clk_i);
    end
  endtask

  task automatic bar_read(input logic [13:0] addr, output logic [31:0] value);
    logic address_taken;
    logic response;
    @(negedge clk_i);
    s_axil_arvalid_i = 1'b1;
    s_axil_araddr_i = addr;
    address_taken = 1'b0;
    while (!address_taken) begin
      #0.1;
      if (s_axil_arready_o === 1'b1) address_taken = 1'b1;
      @(negedge clk_i);
    end
    s_axil_arvalid_i = 1'b0;

    response = 1'b0;
    while (!response) begin
      #0.1;
      if (s_axil_rvalid_o === 1'b1) begin
        response = 1'b1;
        value = s_axil_rdata_o;
        if (s_axil_rresp_o !== 2'b00) fail($sformatf("BAR0 read of %h got RRESP %b", addr, s_axil_rresp_o));
      end
      @(negedge clk_i);
    end
  endtask

  // Back end
  // One descriptor at a time, answered with success a few cycles after it
  // is taken. The slot copy happens at the handshake.
  logic [255:0] flash[FLASH_BLOCKS*16];
  logic backend_busy = 1'b0;
  int backend_due;
  int backend_reads = 0;
  int backend_writes = 0;
  logic [9:0] desc_tag;
  logic [8:0] desc_chunk;
  logic [6:0] desc_slot;
  logic [2:0] desc_op;
  logic desc_all_ns;
  logic [4:0] desc_ns;
  logic [63:0] desc_lba;
  logic [15:0] desc_nlb;
  logic desc_fua;

  task automatic take_descriptor(input logic [115:0] desc);
    int flash_word;
    int slot_word;
    {desc_tag, desc_chunk, desc_slot, desc_op, desc_all_ns, desc_ns, desc_lba, desc_nlb, desc_fua} = desc;
    if (desc_op > 3'd1 || desc_chunk != 0 || desc_all_ns || desc_ns != 0 || desc_lba != TEST_LBA ||
        desc_nlb != 16'(TEST_BLOCKS - 1) || desc_fua || desc_slot >= SLOT_COUNT)
      fail($sformatf("unexpected descriptor op %0d chunk %0d slot %0d ns %0d lba %h nlb %0d fua %b",
                     desc_op, desc_chunk, desc_slot, desc_ns, desc_lba, desc_nlb, desc_fua));
    flash_word = int'(desc_lba - FLASH_LBA) * 16;
    slot_word = int'(desc_slot) * 128;
    for (int word = 0; word < (int'(desc_nlb) + 1) * 16; word++) begin
      if (desc_op == 3'd0) u_buf.mem[slot_word+word] = flash[flash_word+word];
      else flash[flash_word+word] = u_buf.mem[slot_word+word];
    end
    if (desc_op == 3'd0) backend_reads++;
    else backend_writes++;
  endtask

  initial begin
    for (int word = 0; word < FLASH_BLOCKS * 16; word++) flash[word] = {8{32'hF1A5_0000 + word}};
    forever begin
      @(negedge clk_i);
      be_desc_ready_i = !backend_busy;
      be_rsp_valid_i = backend_busy && cycle >= backend_due;
      be_rsp_i = {desc_tag, desc_chunk, desc_slot, 15'd0};

      #0.1;
      if (be_desc_valid_o === 1'b1 && be_desc_ready_i) begin
        take_descriptor(be_desc_o);
        backend_busy = 1'b1;
        backend_due = cycle + 4;
      end
      if (be_rsp_valid_i && be_rsp_ready_o === 1'b1) backend_busy = 1'b0;
      if (be_cancel_valid_o === 1'b1) fail("unexpected back-end cancel");
    end
  end

  // Host memory access
  function automatic int host_word(input logic [63:0] addr);
    return int'((addr - HOST_BASE) >> 5);
  endfunction

  function automatic logic [31:0] host_read32(input logic [63:0] addr);
    return u_host.mem[host_word(addr)][8*addr[4:0]+:32];
  endfunction

  function automatic logic [255:0] pattern(input int word);
    logic [255:0] value;
    for (int lane = 0; lane < 8; lane++) value[32*lane+:32] = 32'h9E37_79B9 * (8 * word + lane + 1);
    return value;
  endfunction

  // Host queues, admin (0) and I/O (1)
  logic [63:0] sq_base[2] = '{ADMIN_SQ, IO_SQ};
  logic [63:0] cq_base[2] = '{ADMIN_CQ, IO_CQ};
  int sq_tail[2] = '{0, 0};
  int cq_head[2] = '{0, 0};
  logic cq_phase[2] = '{1'b1, 1'b1};
  int messages = 0;

  function automatic logic [511:0] make_sqe(input logic [7:0] opcode, input logic [15:0] cid,
                                             input logic [31:0] nsid, input logic [63:0] prp1,
                                             input logic [31:0] dw10, input logic [31:0] dw11,
                                             input logic [31:0] dw12);
    logic [511:0] sqe;
    sqe = '0;
    sqe[31:0] = {cid, 8'h00, opcode};
    sqe[63:32] = nsid;
    sqe[255:192] = prp1;
    sqe[351:320] = dw10;
    sqe[383:352] = dw11;
    sqe[415:384] = dw12;
    return sqe;
  endfunction

  // SGL descriptor: address, length, and type in the upper nibble of byte 15
  function automatic logic [127:0] sgl_desc(input logic [63:0] addr, input logic [31:0] length,
                                            input logic [3:0] kind);
    return {kind, 4'h0, 24'h0, length, addr};
  endfunction

  task automatic put_desc(input logic [63:0] addr, input logic [127:0] desc);
    u_host.mem[host_word(addr)][128*addr[4]+:128] = desc;
  endtask

  function automatic logic [511:0] make_sgl_sqe(input logic [7:0] opcode, input logic [15:0] cid,
                                                 input logic [127:0] sgl1, input logic [31:0] dw12);
    logic [511:0] sqe;
    sqe = make_sqe(opcode, cid, 32'h1, '0, TEST_LBA[31:0], TEST_LBA[63:32], dw12);
    sqe[15:14] = 2'b01;
    sqe[319:192] = sgl1;
    return sqe;
  endfunction

  // Places one SQE, rings the tail doorbell, waits for its CQE and checks it
  task automatic run_command(input int qid, input logic [511:0] sqe);
    logic [63:0] slot_addr;
    logic [63:0] entry_addr;
    logic [31:0] dw2;
    logic [31:0] dw3;
    logic [15:0] cid;
    int waited;

    cid = sqe[31:16];
    slot_addr = sq_base[qid] + 64'(64 * sq_tail[qid]);
    u_host.mem[host_word(slot_addr)] = sqe[255:0];
    u_host.mem[host_word(slot_addr)+1] = sqe[511:256];
    sq_tail[qid] = (sq_tail[qid] + 1) % QUEUE_SIZE;
    bar_write(14'h1000 + 14'(8 * qid), 32'(sq_tail[qid]));

    entry_addr = cq_base[qid] + 64'(16 * cq_head[qid]);
    waited = 0;
    dw3 = host_read32(entry_addr + 12);
    while (dw3[16] !== cq_phase[qid]) begin
      if (waited++ == CQE_WAIT_CYCLES)
        fail($sformatf("no CQE for CID %h on CQ %0d after %0d cycles", cid, qid, CQE_WAIT_CYCLES));
      @(negedge clk_i);
      dw3 = host_read32(entry_addr + 12);
    end
    dw2 = host_read32(entry_addr + 8);
    if (dw3[15:0] !== cid || dw2[31:16] !== 16'(qid) || dw2[15:0] !== 16'(sq_tail[qid]) ||
        dw3[31:17] !== 15'd0)
      fail($sformatf("CQE on CQ %0d is %h %h, expected CID %h SQID %0d SQHD %0d success", qid,
                     dw3, dw2, cid, qid, sq_tail[qid]));
    $display("cycle %0d: CQE CID %h SQID %0d status 0 phase %b", cycle, cid, qid, dw3[16]);

    cq_head[qid] = (cq_head[qid] + 1) % QUEUE_SIZE;
    if (cq_head[qid] == 0) cq_phase[qid] = !cq_phase[qid];
    bar_write(14'h1004 + 14'(8 * qid), 32'(cq_head[qid]));
  endtask

  // Fails on a host or buffer burst whose address has unknown bits
  task automatic check_addresses();
    if (u_host.unknown_addresses != 0 || u_buf.unknown_addresses != 0)
      fail($sformatf("%0d host and %0d buffer beats with an unknown address",
                     u_host.unknown_addresses, u_buf.unknown_addresses));
  endtask

  // Waits for the next MSI-X message and checks its address and data
  task automatic expect_message();
    int waited;
    messages++;
    waited = 0;
    while (u_host.outside_writes < messages) begin
      if (waited++ == MSIX_WAIT_CYCLES) fail($sformatf("no MSI-X message %0d", messages));
      @(negedge clk_i);
    end
    if (u_host.outside_writes != messages || u_host.outside_addr !== MSIX_ADDR ||
        u_host.outside_data !== MSIX_DATA)
      fail($sformatf("MSI-X write %0d to %h with %h, expected %h to %h", u_host.outside_writes,
                     u_host.outside_addr, u_host.outside_data, MSIX_DATA, MSIX_ADDR));
  endtask

  logic [31:0] value;

  initial begin
    msix_en_i = 1'b1;
    msix_fmask_i = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk_i);
    @(negedge clk_i);
    rst_ni = 1'b1;

    // Firmware: slot pool and namespace 1 (2^33 blocks of 512 bytes)
    apb_read(16'h0000, value);
    if (value !== 32'h544E_0100) fail($sformatf("APB ID reads %h", value));
    apb_write(16'h0010, SLOT_BASE[31:0]);
    apb_write(16'h0014, 32'(SLOT_BASE[39:32]));
    apb_write(16'h0018, SLOT_COUNT);
    apb_write(16'h0400, 32'h0);
    apb_write(16'h0404, 32'h2);
    apb_write(16'h0408, 32'h1);

    // Host: admin queues and CC.EN
    bar_write(14'h0024, 32'((QUEUE_SIZE - 1) << 16 | (QUEUE_SIZE - 1)));
    bar_write(14'h0028, ADMIN_SQ[31:0]);
    bar_write(14'h002C, ADMIN_SQ[63:32]);
    bar_write(14'h0030, ADMIN_CQ[31:0]);
    bar_write(14'h0034, ADMIN_CQ[63:32]);
    bar_write(14'h0014, 32'h0046_0001);
    value = '0;
    while (!value[0]) begin
      repeat (16) @(negedge clk_i);
      bar_read(14'h001C, value);
      if (value[1] !== 1'b0) fail($sformatf("CSTS reads %h", value));
    end
    $display("cycle %0d: CSTS.RDY", cycle);

    // I/O CQ 1 on vector 1, then I/O SQ 1
    run_command(0, make_sqe(8'h05, 16'h0001, 32'h0, IO_CQ, 32'((QUEUE_SIZE - 1) << 16 | 1),
                            32'h0001_0003, 32'h0));
    run_command(0, make_sqe(8'h01, 16'h0002, 32'h0, IO_SQ, 32'((QUEUE_SIZE - 1) << 16 | 1),
                            32'h0001_0001, 32'h0));

    // MSI-X vector 1
    bar_write(14'h2010, MSIX_ADDR[31:0]);
    bar_write(14'h2014, MSIX_ADDR[63:32]);
    bar_write(14'h2018, MSIX_DATA);
    bar_write(14'h201C, 32'h0);

    // Write of 4 KiB from one page
    for (int word = 0; word < 128; word++) begin
      u_host.mem[host_word(WRITE_PAGE)+word] = pattern(word);
      u_host.mem[host_word(READ_PAGE)+word] = {32{8'hA5}};
    end
    run_command(1, make_sqe(8'h01, 16'h0021, 32'h1, WRITE_PAGE, TEST_LBA[31:0], TEST_LBA[63:32],
                            32'(TEST_BLOCKS - 1)));
    check_addresses();
    expect_message();
    if (backend_writes != 1) fail($sformatf("%0d back-end write descriptors", backend_writes));
    for (int word = 0; word < 128; word++) begin
      if (flash[int'(TEST_LBA - FLASH_LBA)*16+word] !== pattern(word))
        fail($sformatf("written block data word %0d is %h, expected %h", word,
                       flash[int'(TEST_LBA - FLASH_LBA)*16+word], pattern(word)));
    end

    // Read of the same blocks into another page
    run_command(1, make_sqe(8'h02, 16'h0022, 32'h1, READ_PAGE, TEST_LBA[31:0], TEST_LBA[63:32],
                            32'(TEST_BLOCKS - 1)));
    check_addresses();
    expect_message();
    if (backend_reads != 1) fail($sformatf("%0d back-end read descriptors", backend_reads));
    for (int word = 0; word < 128; word++) begin
      if (u_host.mem[host_word(READ_PAGE)+word] !== pattern(word))
        fail($sformatf("read data word %0d is %h, expected %h", word,
                       u_host.mem[host_word(READ_PAGE)+word], pattern(word)));
    end

    // SGL Write of 4 KiB: one segment of three data blocks that take the
    // page out of order (1 KiB at 0x800, 2 KiB at 0x000, 1 KiB at 0xC00)
    for (int word = 0; word < 128; word++) u_host.mem[host_word(SGL_PAGE)+word] = pattern(word + 128);
    put_desc(SGL_LIST, sgl_desc(SGL_PAGE + 64'h800, 32'd1024, 4'h0));
    put_desc(SGL_LIST + 16, sgl_desc(SGL_PAGE, 32'd2048, 4'h0));
    put_desc(SGL_LIST + 32, sgl_desc(SGL_PAGE + 64'hC00, 32'd1024, 4'h0));
    run_command(1, make_sgl_sqe(8'h01, 16'h0023, sgl_desc(SGL_LIST, 32'd48, 4'h3), 32'(TEST_BLOCKS - 1)));
    check_addresses();
    expect_message();
    if (backend_writes != 2) fail($sformatf("%0d back-end write descriptors", backend_writes));
    for (int word = 0; word < 128; word++) begin
      int source;
      source = word < 32 ? 64 + word : word < 96 ? word - 32 : word;
      if (flash[int'(TEST_LBA - FLASH_LBA)*16+word] !== pattern(source + 128))
        fail($sformatf("SGL written block data word %0d is %h, expected %h", word,
                       flash[int'(TEST_LBA - FLASH_LBA)*16+word], pattern(source + 128)));
    end

    // SGL Read of the same blocks, in two chained segments: 2 KiB to the
    // upper half of the read page, then 2 KiB to its lower half
    for (int word = 0; word < 128; word++) u_host.mem[host_word(READ_PAGE)+word] = {32{8'hA5}};
    put_desc(SGL_LIST + 64'h200, sgl_desc(READ_PAGE + 64'h800, 32'd2048, 4'h0));
    put_desc(SGL_LIST + 64'h210, sgl_desc(SGL_LIST + 64'h400, 32'd16, 4'h3));
    put_desc(SGL_LIST + 64'h400, sgl_desc(READ_PAGE, 32'd2048, 4'h0));
    run_command(1, make_sgl_sqe(8'h02, 16'h0024, sgl_desc(SGL_LIST + 64'h200, 32'd32, 4'h2),
                                32'(TEST_BLOCKS - 1)));
    check_addresses();
    expect_message();
    if (backend_reads != 2) fail($sformatf("%0d back-end read descriptors", backend_reads));
    for (int word = 0; word < 128; word++) begin
      int source;
      source = word < 64 ? word + 64 : word - 64;
      if (u_host.mem[host_word(READ_PAGE)+word] !== flash[int'(TEST_LBA - FLASH_LBA)*16+source])
        fail($sformatf("SGL read data word %0d is %h, expected %h", word, u_host.mem[host_word(READ_PAGE)+word],
                       flash[int'(TEST_LBA - FLASH_LBA)*16+source]));
    end

    // Nothing else on the host bus
    repeat (100) @(negedge clk_i);
    if (u_host.outside_writes != messages || u_host.outside_reads != 0 || u_host.burst_errors != 0 ||
        u_buf.outside_writes != 0 || u_buf.outside_reads != 0 || u_buf.burst_errors != 0)
      fail($sformatf("stray accesses: host %0d writes %0d reads, buffer %0d writes %0d reads, %0d bad bursts",
                     u_host.outside_writes - messages, u_host.outside_reads, u_buf.outside_writes,
                     u_buf.outside_reads, u_host.burst_errors + u_buf.burst_errors));

    $display("PASS gl_test (%0d cycles)", cycle);
    $finish;
  end

endmodule
