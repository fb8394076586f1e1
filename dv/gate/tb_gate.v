// Gate-level check: the synthesized netlist leaves reset with every control output known, and
// then floods one frame from trunk 0 as in the trunk-to-trunk step of top-smoke
`timescale 1ns / 1ps

module tb_gate #(
    parameter NUM_SPUR  = 12,
    parameter NUM_TRUNK = 2
);

  localparam CORE_HALF = 1.25;
  localparam MII_HALF = 200.0;
  localparam GMII_HALF = 4.0;
  localparam RESET_NS = 2000;
  localparam SETTLE_NS = 10000;
  localparam READY_LIMIT = 40000;
  localparam [31:0] ID_VALUE = 32'h49434E54;
  localparam FRAME_LEN = 64;
  localparam WIRE_LEN = FRAME_LEN + 8;
  localparam FLOOD_NS = 8000;
  localparam REPEAT_NS = 2000;
  localparam RECOVERY_CYCLES = 16;
  localparam PROGRESS_NS = 1000;

  // Clocks
  reg clk_core = 1'b0;
  reg [NUM_SPUR-1:0] mii_rx_clk = {NUM_SPUR{1'b0}};
  reg [NUM_SPUR-1:0] mii_tx_clk = {NUM_SPUR{1'b0}};
  reg [NUM_TRUNK-1:0] gmii_rx_clk = {NUM_TRUNK{1'b0}};
  reg [NUM_TRUNK-1:0] gmii_tx_clk = {NUM_TRUNK{1'b0}};

  always #(CORE_HALF) clk_core = !clk_core;

  // Line clocks start at different phases, as they would from separate PHYs.
  genvar g;
  generate
    for (g = 0; g < NUM_SPUR; g = g + 1) begin : g_mii
      initial begin
        #(7.0 * g + 1.0);
        forever #(MII_HALF) mii_rx_clk[g] = !mii_rx_clk[g];
      end
      initial begin
        #(11.0 * g + 3.0);
        forever #(MII_HALF) mii_tx_clk[g] = !mii_tx_clk[g];
      end
    end
    for (g = 0; g < NUM_TRUNK; g = g + 1) begin : g_gmii
      initial begin
        #(0.7 * g + 0.3);
        forever #(GMII_HALF) gmii_rx_clk[g] = !gmii_rx_clk[g];
      end
      initial begin
        #(0.9 * g + 0.5);
        forever #(GMII_HALF) gmii_tx_clk[g] = !gmii_tx_clk[g];
      end
    end
  endgenerate

  // Stimulus
  reg rst_n = 1'b0;
  reg apb_psel = 1'b0;
  reg apb_penable = 1'b0;
  reg apb_pwrite = 1'b0;
  reg [15:0] apb_paddr = 16'h0000;
  reg [7:0] trunk_rxd = 8'h00;
  reg trunk_rx_dv = 1'b0;

  // trunk 0 drives, any other trunk is idle
  wire [8*NUM_TRUNK-1:0] trunk_rxd_all = trunk_rxd;
  wire [NUM_TRUNK-1:0] trunk_rx_dv_all = trunk_rx_dv;
  wire [4*NUM_SPUR-1:0] mii_txd;
  wire [NUM_SPUR-1:0] mii_tx_en;
  wire [NUM_SPUR-1:0] mii_tx_er;
  wire [NUM_TRUNK-1:0] gmii_gtx_clk;
  wire [8*NUM_TRUNK-1:0] gmii_txd;
  wire [NUM_TRUNK-1:0] gmii_tx_en;
  wire [NUM_TRUNK-1:0] gmii_tx_er;
  wire [31:0] apb_prdata;
  wire apb_pready;
  wire apb_pslverr;
  wire irq;
  wire ptp_pps;
  wire [47:0] ptp_time_sec;
  wire [29:0] ptp_time_ns;
  wire ptp_time_valid;

  icn_switch dut (
      .clk_core      (clk_core),
      .rst_core_n    (rst_n),
      .mii_rx_clk    (mii_rx_clk),
      .mii_rxd       ({4 * NUM_SPUR{1'b0}}),
      .mii_rx_dv     ({NUM_SPUR{1'b0}}),
      .mii_rx_er     ({NUM_SPUR{1'b0}}),
      .mii_tx_clk    (mii_tx_clk),
      .mii_txd       (mii_txd),
      .mii_tx_en     (mii_tx_en),
      .mii_tx_er     (mii_tx_er),
      .rst_spur_rx_n ({NUM_SPUR{rst_n}}),
      .rst_spur_tx_n ({NUM_SPUR{rst_n}}),
      .gmii_rx_clk   (gmii_rx_clk),
      .gmii_rxd      (trunk_rxd_all),
      .gmii_rx_dv    (trunk_rx_dv_all),
      .gmii_rx_er    ({NUM_TRUNK{1'b0}}),
      .gmii_tx_clk   (gmii_tx_clk),
      .gmii_gtx_clk  (gmii_gtx_clk),
      .gmii_txd      (gmii_txd),
      .gmii_tx_en    (gmii_tx_en),
      .gmii_tx_er    (gmii_tx_er),
      .rst_trunk_rx_n({NUM_TRUNK{rst_n}}),
      .rst_trunk_tx_n({NUM_TRUNK{rst_n}}),
      .apb_psel      (apb_psel),
      .apb_penable   (apb_penable),
      .apb_pwrite    (apb_pwrite),
      .apb_paddr     (apb_paddr),
      .apb_pwdata    (32'h0000_0000),
      .apb_pstrb     (4'h0),
      .apb_prdata    (apb_prdata),
      .apb_pready    (apb_pready),
      .apb_pslverr   (apb_pslverr),
      .irq           (irq),
      .ptp_pps       (ptp_pps),
      .ptp_time_sec  (ptp_time_sec),
      .ptp_time_ns   (ptp_time_ns),
      .ptp_time_valid(ptp_time_valid)
  );

  // Output checks
  localparam NUM_CONTROL = 9;

  integer errors = 0;
  reg checking = 1'b0;
  wire [NUM_CONTROL-1:0] control_unknown = {
    ^mii_tx_en === 1'bx,
    ^mii_tx_er === 1'bx,
    ^gmii_tx_en === 1'bx,
    ^gmii_tx_er === 1'bx,
    ^apb_pready === 1'bx,
    ^apb_pslverr === 1'bx,
    ^irq === 1'bx,
    ^ptp_pps === 1'bx,
    ^ptp_time_valid === 1'bx
  };
  reg [8*16-1:0] control_name[0:NUM_CONTROL-1];
  integer unknown_cycles[0:NUM_CONTROL-1];
  integer unknown_first[0:NUM_CONTROL-1];
  integer unknown_last[0:NUM_CONTROL-1];
  integer output_index;

  initial begin
    control_name[8] = "mii_tx_en";
    control_name[7] = "mii_tx_er";
    control_name[6] = "gmii_tx_en";
    control_name[5] = "gmii_tx_er";
    control_name[4] = "apb_pready";
    control_name[3] = "apb_pslverr";
    control_name[2] = "irq";
    control_name[1] = "ptp_pps";
    control_name[0] = "ptp_time_valid";
    for (output_index = 0; output_index < NUM_CONTROL; output_index = output_index + 1)
      unknown_cycles[output_index] = 0;
  end

  always @(posedge clk_core) begin
    if (checking && control_unknown != {NUM_CONTROL{1'b0}}) begin
      for (output_index = 0; output_index < NUM_CONTROL; output_index = output_index + 1) begin
        if (control_unknown[output_index]) begin
          if (unknown_cycles[output_index] == 0) begin
            errors = errors + 1;
            unknown_first[output_index] = $time;
            $display("ERROR %0d ns: %0s has unknown bits", $time, control_name[output_index]);
          end
          unknown_cycles[output_index] = unknown_cycles[output_index] + 1;
          unknown_last[output_index]   = $time;
        end
      end
    end
  end

  // Progress, flushed so that a long run shows how far it got
  reg [8*16-1:0] step = "reset";

  initial begin
    forever begin
      #(PROGRESS_NS);
      $display("%0d ns: %0s, %0d errors", $time, step, errors);
      $fflush;
    end
  end

  // Frame on the wire: preamble, SFD, an unknown unicast DA, FCS last
  reg [7:0] wire_bytes[0:WIRE_LEN-1];
  integer i;
  integer bit_idx;
  reg [31:0] crc;

  initial begin
    for (i = 0; i < 7; i = i + 1) wire_bytes[i] = 8'h55;
    wire_bytes[7] = 8'hD5;
    for (i = 0; i < 6; i = i + 1) wire_bytes[8+i] = (i == 0) ? 8'h02 : (i == 5) ? 8'h07 : 8'h0D;
    for (i = 0; i < 6; i = i + 1) wire_bytes[14+i] = (i == 0) ? 8'h02 : (i == 5) ? 8'h01 : 8'h0C;
    wire_bytes[20] = 8'h88;
    wire_bytes[21] = 8'hB5;
    for (i = 22; i < WIRE_LEN - 4; i = i + 1) wire_bytes[i] = i * 7;
    crc = 32'hFFFFFFFF;
    for (i = 8; i < WIRE_LEN - 4; i = i + 1) begin
      crc = crc ^ wire_bytes[i];
      for (bit_idx = 0; bit_idx < 8; bit_idx = bit_idx + 1)
        crc = crc[0] ? (crc >> 1) ^ 32'hEDB88320 : crc >> 1;
    end
    crc = ~crc;
    for (i = 0; i < 4; i = i + 1) wire_bytes[WIRE_LEN-4+i] = crc[8*i+:8];
  end

  // Trunk 1 monitor, sampled at the falling edge where the outputs are stable
  integer trunk_got = 0;
  integer trunk_bad = 0;
  integer trunk_frames = 0;
  reg trunk_in = 1'b0;

  generate
    if (NUM_TRUNK > 1) begin : g_trunk1
      always @(negedge gmii_tx_clk[1]) begin
        if (gmii_tx_en[1] === 1'b1) begin
          if (trunk_got < WIRE_LEN && gmii_txd[15:8] !== wire_bytes[trunk_got])
            trunk_bad = trunk_bad + 1;
          if (gmii_tx_er[1] !== 1'b0) trunk_bad = trunk_bad + 1;
          trunk_got = trunk_got + 1;
          trunk_in  = 1'b1;
        end else if (trunk_in) begin
          trunk_in = 1'b0;
          trunk_frames = trunk_frames + 1;
        end
      end
    end
  endgenerate

  // The source trunk never sends, and every spur starts its copy
  reg source_sent = 1'b0;
  reg [NUM_SPUR-1:0] spur_started = {NUM_SPUR{1'b0}};

  always @(posedge clk_core) begin
    if (checking) begin
      if (gmii_tx_en[0] === 1'b1) source_sent <= 1'b1;
      spur_started <= spur_started | mii_tx_en;
    end
  end

  // APB read
  // An unknown pready is already an error of the output check, so the wait ends there rather
  // than at the limit.
  integer cycles;
  reg read_ok;
  reg read_error;
  reg [31:0] read_data;

  task apb_read;
    input [15:0] address;
    output [31:0] data;
    begin
      @(negedge clk_core);
      apb_psel  = 1'b1;
      apb_paddr = address;
      @(negedge clk_core) apb_penable = 1'b1;
      cycles = 0;
      @(posedge clk_core);
      while (apb_pready === 1'b0 && cycles < READY_LIMIT) begin
        cycles = cycles + 1;
        @(posedge clk_core);
      end
      read_ok = apb_pready === 1'b1;
      read_error = apb_pslverr;
      data = apb_prdata;
      if (!read_ok) begin
        errors = errors + 1;
        $display("ERROR: read of %h, pready %b after %0d wait cycles", address, apb_pready,
                 cycles);
      end
      @(negedge clk_core);
      apb_psel    = 1'b0;
      apb_penable = 1'b0;
    end
  endtask

  // Sequence
  localparam [15:0] TRUNK0_MIB = 16'h2000 + 12 * 16'h100;
  integer flood_ns;
  integer counter;
  integer port;

  initial begin
    #(RESET_NS);
    @(negedge clk_core) rst_n = 1'b1;
    step = "settle";
    #(SETTLE_NS);
    @(negedge clk_core) checking = 1'b1;

    // The ID register answers once the init walk is over.
    step = "ID read";
    apb_read(16'h0000, read_data);
    if (read_ok && (read_data !== ID_VALUE || read_error !== 1'b0)) begin
      errors = errors + 1;
      $display("ERROR: ID read returned %h, pslverr %b", read_data, read_error);
    end else if (read_ok) begin
      $display("ID read %h after %0d wait cycles", read_data, cycles);
    end

    // Flood: one frame into trunk 0, sent whole on trunk 1, started on every spur
    // A frame that starts within 16 receive clock cycles of the walk's end may be lost, and the
    // ID read ends with the walk, so we wait twice that.
    step = "flood";
    repeat (2 * RECOVERY_CYCLES) @(negedge gmii_rx_clk[0]);
    for (i = 0; i < WIRE_LEN; i = i + 1) begin
      trunk_rx_dv = 1'b1;
      trunk_rxd   = wire_bytes[i];
      @(negedge gmii_rx_clk[0]);
    end
    trunk_rx_dv = 1'b0;
    trunk_rxd   = 8'h00;

    // The wait ends early once every copy is seen, but still leaves time for a second copy.
    flood_ns = 0;
    while (flood_ns < FLOOD_NS &&
           !(spur_started === {NUM_SPUR{1'b1}} && (NUM_TRUNK < 2 || trunk_frames > 0))) begin
      #(100);
      flood_ns = flood_ns + 100;
    end
    if (flood_ns < FLOOD_NS) $display("copies seen within %0d ns of the frame", flood_ns);
    step = "repeat watch";
    #(REPEAT_NS);

    // Every present port has left its receive and transmit resets.
    step = "port status";
    for (port = 0; port < 12 + NUM_TRUNK; port = port + 1) begin
      if (port < NUM_SPUR || port >= 12) begin
        apb_read(16'h1000 + 16'h40 * port + 16'h0C, read_data);
        if (read_ok && (read_data[3:2] !== 2'b00 || read_error !== 1'b0)) begin
          errors = errors + 1;
          $display("ERROR: port %0d PORT_STATUS %h, still in reset", port, read_data);
        end
      end
    end

    // a build with one trunk has no second trunk to carry the frame whole
    if (NUM_TRUNK < 2) begin
      $display("NOTE: one trunk, so only the spurs' copies are checked");
    end else if (trunk_frames != 1 || trunk_got != WIRE_LEN || trunk_bad != 0) begin
      errors = errors + 1;
      $display("ERROR: trunk 1 sent %0d frames, %0d bytes, %0d wrong", trunk_frames, trunk_got,
               trunk_bad);
    end else begin
      $display("flooded frame sent whole on trunk 1");
    end
    if (source_sent) begin
      errors = errors + 1;
      $display("ERROR: the frame went back out of trunk 0");
    end
    if (spur_started !== {NUM_SPUR{1'b1}}) begin
      errors = errors + 1;
      $display("ERROR: spurs that started the flooded frame: %b", spur_started);
    end

    // Receive counters of trunk 0, to show where a lost frame went
    if (errors != 0) begin
      apb_read(TRUNK0_MIB, read_data);
      $display("trunk 0 RX_FRAMES %0d", read_data);
      for (counter = 33; counter < 55; counter = counter + 1) begin
        apb_read(TRUNK0_MIB + 4 * counter, read_data);
        if (read_data !== 32'd0) $display("trunk 0 drop reason %0d: %0d", counter - 32, read_data);
      end
    end

    // Unknown control outputs, with the values they ended on
    for (output_index = NUM_CONTROL - 1; output_index >= 0; output_index = output_index - 1) begin
      if (unknown_cycles[output_index] != 0)
        $display("unknown: %0s in %0d cycles, %0d to %0d ns", control_name[output_index],
                 unknown_cycles[output_index], unknown_first[output_index],
                 unknown_last[output_index]);
    end
    $display("end values: mii_tx_en %b, mii_tx_er %b, gmii_tx_en %b, gmii_tx_er %b", mii_tx_en,
             mii_tx_er, gmii_tx_en, gmii_tx_er);
    $display("end values: pready %b, pslverr %b, irq %b, pps %b, time_valid %b", apb_pready,
             apb_pslverr, irq, ptp_pps, ptp_time_valid);
    if (^{mii_txd, gmii_txd, ptp_time_sec, ptp_time_ns} === 1'bx)
      $display("NOTE: data outputs still hold unknown bits");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $fflush;
    $finish;
  end

endmodule
