// AXI4-Lite front end of the control unit
//
// Each channel has a one-entry buffer, and writes and reads are each served one at a time in
// order of arrival. Register accesses complete in one cycle. Code-memory accesses go to the code
// generator one at a time, and a write with partial strobes there is done as read, merge and
// write.
module tbs_control_axil
  import tbs_pkg::*;
  import tbs_control_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic [    AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic                       s_axil_awvalid,
    output logic                       s_axil_awready,
    input  logic [    AXIL_DATA_W-1:0] s_axil_wdata,
    input  logic [  AXIL_DATA_W/8-1:0] s_axil_wstrb,
    input  logic                       s_axil_wvalid,
    output logic                       s_axil_wready,
    output logic [                1:0] s_axil_bresp,
    output logic                       s_axil_bvalid,
    input  logic                       s_axil_bready,
    input  logic [    AXIL_ADDR_W-1:0] s_axil_araddr,
    input  logic                       s_axil_arvalid,
    output logic                       s_axil_arready,
    output logic [    AXIL_DATA_W-1:0] s_axil_rdata,
    output logic [                1:0] s_axil_rresp,
    output logic                       s_axil_rvalid,
    input  logic                       s_axil_rready,
    output logic                       axil_regs_write_valid,
    output logic [    AXIL_ADDR_W-1:0] axil_regs_write_addr,
    output logic [    AXIL_DATA_W-1:0] axil_regs_write_data,
    output logic [                3:0] axil_regs_write_strb,
    input  logic [                1:0] regs_axil_write_resp,
    output logic                       axil_regs_read_valid,
    output logic [    AXIL_ADDR_W-1:0] axil_regs_read_addr,
    input  logic [    AXIL_DATA_W-1:0] regs_axil_read_data,
    input  logic [                1:0] regs_axil_read_resp,
    input  logic                       regs_axil_mem_write_allowed,
    output logic                       control_codegen_mem_write,
    output logic                       control_codegen_mem_read,
    output logic [CODE_MEM_ADDR_W-1:0] control_codegen_mem_addr,
    output logic [               31:0] control_codegen_mem_wdata,
    input  logic                       codegen_control_mem_rvalid,
    input  logic [               31:0] codegen_control_mem_rdata
);

  typedef enum logic [1:0] {
    WRITE_IDLE,
    WRITE_MEM_READ,
    WRITE_MEM_WAIT,
    WRITE_MEM_WRITE
  } write_state_e;

  // Channel buffers
  logic aw_full_q;
  logic [AXIL_ADDR_W-1:0] aw_addr_q;
  logic w_full_q;
  logic [AXIL_DATA_W-1:0] w_data_q;
  logic [3:0] w_strb_q;
  logic bvalid_q;
  logic [1:0] bresp_q;
  logic ar_full_q;
  logic [AXIL_ADDR_W-1:0] ar_addr_q;
  logic rvalid_q;
  logic [1:0] rresp_q;
  logic [AXIL_DATA_W-1:0] rdata_q;
  logic read_wait_q;

  write_state_e write_state_q;
  logic [31:0] merge_data_q;

  // Code-memory port
  logic mem_busy_q;
  logic mem_owner_write_q;
  logic mem_write_q;
  logic mem_read_q;
  logic [CODE_MEM_ADDR_W-1:0] mem_addr_q;
  logic [31:0] mem_wdata_q;

  logic aw_fire;
  logic w_fire;
  logic b_fire;
  logic ar_fire;
  logic r_fire;
  logic write_ready;
  logic write_is_mem;
  logic read_is_mem;
  logic write_done;
  logic [1:0] write_resp;
  logic mem_write_issue;
  logic mem_write_refused;
  logic [31:0] mem_write_data;
  logic mem_read_for_write;
  logic mem_read_for_read;
  logic mem_rvalid_write;
  logic mem_rvalid_read;
  logic [31:0] strobe_mask;
  logic [31:0] merged_word;

  // The ready outputs follow rst_n itself, so no transfer is taken during reset and the first
  // cycle after reset already accepts one.
  assign s_axil_awready = rst_n && !aw_full_q;
  assign s_axil_wready = rst_n && !w_full_q;
  assign s_axil_arready = rst_n && !ar_full_q;
  assign s_axil_bvalid = bvalid_q;
  assign s_axil_bresp = bresp_q;
  assign s_axil_rvalid = rvalid_q;
  assign s_axil_rresp = rresp_q;
  assign s_axil_rdata = rdata_q;

  assign aw_fire = s_axil_awvalid && s_axil_awready;
  assign w_fire = s_axil_wvalid && s_axil_wready;
  assign b_fire = bvalid_q && s_axil_bready;
  assign ar_fire = s_axil_arvalid && s_axil_arready;
  assign r_fire = rvalid_q && s_axil_rready;

  // Window decode
  assign write_is_mem = aw_addr_q[AXIL_ADDR_W-1:8] == ADDR_CODE_MEM[AXIL_ADDR_W-1:8];
  assign read_is_mem = ar_addr_q[AXIL_ADDR_W-1:8] == ADDR_CODE_MEM[AXIL_ADDR_W-1:8];
  assign write_ready = aw_full_q && w_full_q && !bvalid_q;

  for (genvar b = 0; b < 4; b++) begin : g_strobe_mask
    assign strobe_mask[8*b+:8] = {8{w_strb_q[b]}};
  end

  assign merged_word = (codegen_control_mem_rdata & ~strobe_mask) | (w_data_q & strobe_mask);
  assign mem_rvalid_write = codegen_control_mem_rvalid && mem_busy_q && mem_owner_write_q;
  assign mem_rvalid_read = codegen_control_mem_rvalid && mem_busy_q && !mem_owner_write_q;

  // Write service
  always_comb begin
    axil_regs_write_valid = 1'b0;
    write_done = 1'b0;
    write_resp = RESP_OKAY;
    mem_write_issue = 1'b0;
    mem_write_refused = 1'b0;
    mem_write_data = w_data_q;
    mem_read_for_write = 1'b0;
    unique case (write_state_q)
      WRITE_IDLE: begin
        if (write_ready && !write_is_mem) begin
          axil_regs_write_valid = 1'b1;
          write_done = 1'b1;
          write_resp = regs_axil_write_resp;
        end else if (write_ready && !regs_axil_mem_write_allowed) begin
          mem_write_refused = 1'b1;
        end else if (write_ready && w_strb_q == 4'hF && !mem_busy_q) begin
          mem_write_issue = 1'b1;
        end
      end
      WRITE_MEM_READ: mem_read_for_write = !mem_busy_q;
      WRITE_MEM_WRITE: begin
        mem_write_data = merge_data_q;
        if (regs_axil_mem_write_allowed) begin
          mem_write_issue = 1'b1;
        end else begin
          mem_write_refused = 1'b1;
        end
      end
      default: ;
    endcase
    if (mem_write_issue) begin
      write_done = 1'b1;
    end
    if (mem_write_refused) begin
      write_done = 1'b1;
      write_resp = RESP_SLVERR;
    end
  end

  // Reads wait while the write side holds or wants the code-memory port
  assign mem_read_for_read = ar_full_q && !rvalid_q && !read_wait_q && read_is_mem &&
      !mem_busy_q && !mem_write_issue && !mem_read_for_write && write_state_q != WRITE_MEM_WRITE;
  assign axil_regs_read_valid = ar_full_q && !rvalid_q && !read_is_mem;
  assign axil_regs_read_addr = ar_addr_q;
  assign axil_regs_write_addr = aw_addr_q;
  assign axil_regs_write_data = w_data_q;
  assign axil_regs_write_strb = w_strb_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_full_q <= 1'b0;
      aw_addr_q <= '0;
      w_full_q <= 1'b0;
      w_data_q <= '0;
      w_strb_q <= '0;
      bvalid_q <= 1'b0;
      bresp_q <= RESP_OKAY;
      write_state_q <= WRITE_IDLE;
      merge_data_q <= '0;
    end else begin
      if (aw_fire) begin
        aw_full_q <= 1'b1;
        aw_addr_q <= s_axil_awaddr;
      end else if (b_fire) begin
        aw_full_q <= 1'b0;
      end
      if (w_fire) begin
        w_full_q <= 1'b1;
        w_data_q <= s_axil_wdata;
        w_strb_q <= s_axil_wstrb;
      end else if (b_fire) begin
        w_full_q <= 1'b0;
      end

      if (write_done) begin
        bvalid_q <= 1'b1;
        bresp_q  <= write_resp;
      end else if (b_fire) begin
        bvalid_q <= 1'b0;
      end

      unique case (write_state_q)
        WRITE_IDLE: begin
          if (write_ready && write_is_mem && regs_axil_mem_write_allowed && w_strb_q != 4'hF) begin
            write_state_q <= WRITE_MEM_READ;
          end
        end
        WRITE_MEM_READ: begin
          if (mem_read_for_write) begin
            write_state_q <= WRITE_MEM_WAIT;
          end
        end
        WRITE_MEM_WAIT: begin
          if (mem_rvalid_write) begin
            merge_data_q  <= merged_word;
            write_state_q <= WRITE_MEM_WRITE;
          end
        end
        default: write_state_q <= WRITE_IDLE;
      endcase
    end
  end

  // Read service
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_full_q <= 1'b0;
      ar_addr_q <= '0;
      rvalid_q <= 1'b0;
      rresp_q <= RESP_OKAY;
      rdata_q <= '0;
      read_wait_q <= 1'b0;
    end else begin
      if (ar_fire) begin
        ar_full_q <= 1'b1;
        ar_addr_q <= s_axil_araddr;
      end else if (r_fire) begin
        ar_full_q <= 1'b0;
      end

      if (mem_read_for_read) begin
        read_wait_q <= 1'b1;
      end else if (mem_rvalid_read) begin
        read_wait_q <= 1'b0;
      end

      if (axil_regs_read_valid) begin
        rvalid_q <= 1'b1;
        rresp_q  <= regs_axil_read_resp;
        rdata_q  <= regs_axil_read_data;
      end else if (mem_rvalid_read) begin
        rvalid_q <= 1'b1;
        rresp_q  <= RESP_OKAY;
        rdata_q  <= codegen_control_mem_rdata;
      end else if (r_fire) begin
        rvalid_q <= 1'b0;
      end
    end
  end

  // Code-memory port, one access at a time
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mem_busy_q <= 1'b0;
      mem_owner_write_q <= 1'b0;
      mem_write_q <= 1'b0;
      mem_read_q <= 1'b0;
      mem_addr_q <= '0;
      mem_wdata_q <= '0;
    end else begin
      mem_write_q <= mem_write_issue;
      mem_read_q  <= mem_read_for_write || mem_read_for_read;
      if (mem_write_issue || mem_read_for_write) begin
        mem_addr_q <= aw_addr_q[CODE_MEM_ADDR_W+1:2];
      end else if (mem_read_for_read) begin
        mem_addr_q <= ar_addr_q[CODE_MEM_ADDR_W+1:2];
      end
      if (mem_write_issue) begin
        mem_wdata_q <= mem_write_data;
      end
      if (mem_read_for_write || mem_read_for_read) begin
        mem_busy_q <= 1'b1;
        mem_owner_write_q <= mem_read_for_write;
      end else if (codegen_control_mem_rvalid) begin
        mem_busy_q <= 1'b0;
      end
    end
  end

  assign control_codegen_mem_write = mem_write_q;
  assign control_codegen_mem_read  = mem_read_q;
  assign control_codegen_mem_addr  = mem_addr_q;
  assign control_codegen_mem_wdata = mem_wdata_q;

endmodule
