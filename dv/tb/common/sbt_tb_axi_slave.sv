module sbt_tb_axi_slave (
    input  logic         clk,
    input  logic         rst_n,
    input  logic         awvalid,
    output logic         awready,
    input  logic [ 63:0] awaddr,
    input  logic [  7:0] awlen,
    input  logic [  2:0] awsize,
    input  logic [  1:0] awburst,
    input  logic [  3:0] awid,
    input  logic         wvalid,
    output logic         wready,
    input  logic [127:0] wdata,
    input  logic [ 15:0] wstrb,
    input  logic         wlast,
    output logic         bvalid,
    input  logic         bready,
    output logic [  1:0] bresp,
    output logic [  3:0] bid
);

  import sbt_tb_pkg::*;

  localparam int MAX_OUTSTANDING = 16;
  localparam int BURST_BEATS = 16;

  // KNOBS
  bit expect_idle = 1'b1;
  int aw_ready_percent = 80;
  int w_ready_percent = 80;
  int min_latency = 20;
  int max_latency = 200;
  int error_per_mille = 0;

  // STATE
  logic [127:0] memory[logic [63:0]];
  logic [63:0] burst_address[$];
  int beats_in_burst;
  int outstanding;
  longint unsigned response_due[$];
  logic [1:0] response_code[$];
  longint unsigned cycle;
  longint unsigned bursts_written;
  longint unsigned errors_injected;
  rand_source rng;

  int seed = 1;

  initial begin
    void'($value$plusargs("seed=%d", seed));
    rng = new(64'(seed) ^ 64'h00a5_1a7e);
    void'($value$plusargs("axi_error_per_mille=%d", error_per_mille));
    void'($value$plusargs("axi_max_latency=%d", max_latency));
    awready = 1'b0;
    wready = 1'b0;
    bvalid = 1'b0;
    bresp = 2'b00;
    bid = 4'h0;
  end

  // IDLE CHECK
  // Used while the design has no AXI writer.
  always @(posedge clk) begin
    if (expect_idle && rst_n === 1'b1 && (awvalid !== 1'b0 || wvalid !== 1'b0))
      fail($sformatf("AXI not idle: awvalid %b wvalid %b", awvalid, wvalid));
  end

  // WRITE ADDRESS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      awready <= 1'b0;
      wready <= 1'b0;
      bvalid <= 1'b0;
      burst_address.delete();
      response_due.delete();
      response_code.delete();
      beats_in_burst = 0;
      outstanding = 0;
      cycle <= 0;
    end else if (!expect_idle) begin
      cycle <= cycle + 1;

      if (awvalid && awready) begin
        if (awlen != 8'd15 || awsize != 3'd4 || awburst != 2'b01)
          fail($sformatf("AXI burst 0x%h: len %0d size %0d burst %0d", awaddr, awlen, awsize,
                         awburst));
        if (awaddr[7:0] != 8'h00) fail($sformatf("AXI burst 0x%h not 256-byte aligned", awaddr));
        if (awaddr[11:0] > 12'hf00) fail($sformatf("AXI burst 0x%h crosses 4 KB", awaddr));
        if (outstanding == MAX_OUTSTANDING)
          fail($sformatf("AXI burst 0x%h beyond %0d outstanding", awaddr, MAX_OUTSTANDING));
        burst_address.push_back(awaddr);
        outstanding++;
      end
      awready <= rng.chance(32'(aw_ready_percent));

      // WRITE DATA
      if (wvalid && wready) begin
        if (burst_address.size() == 0) begin
          fail("AXI W beat ahead of its address");
        end else begin
          memory[burst_address[0] + 64'(16 * beats_in_burst)] = wdata;
          if (wstrb != 16'hffff) fail($sformatf("AXI W strobe %h", wstrb));
          beats_in_burst++;
          if (wlast != (beats_in_burst == BURST_BEATS))
            fail($sformatf("AXI WLAST %b on beat %0d", wlast, beats_in_burst));
          if (beats_in_burst == BURST_BEATS) begin
            logic [1:0] code;
            code = (rng.below(1000) < 32'(error_per_mille)) ? 2'b10 : 2'b00;
            if (code != 2'b00) errors_injected++;
            response_due.push_back(cycle + 64'(rng.between(min_latency, max_latency)));
            response_code.push_back(code);
            void'(burst_address.pop_front());
            beats_in_burst = 0;
            bursts_written++;
          end
        end
      end
      wready <= rng.chance(32'(w_ready_percent));

      // WRITE RESPONSE
      if (bvalid && bready) begin
        bvalid <= 1'b0;
        outstanding--;
      end else if (!bvalid && response_due.size() > 0 && response_due[0] <= cycle) begin
        void'(response_due.pop_front());
        bresp <= response_code.pop_front();
        bid <= 4'h0;
        bvalid <= 1'b1;
      end
    end
  end

endmodule
