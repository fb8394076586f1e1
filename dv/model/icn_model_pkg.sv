// DPI-C imports of the reference model; constants match icn_model.h

package icn_model_pkg;

  // The open-array arguments below take only fixed-size arrays when built with Verilator, so
  // callers keep frames in arrays such as byte unsigned frame[2048] and pass the length.

  // rx line flags
  localparam int ICN_LF_RX_ER     = 'h001;
  localparam int ICN_LF_DRIBBLE   = 'h002;
  localparam int ICN_LF_NO_SFD    = 'h004;
  localparam int ICN_LF_TIMEOUT   = 'h008;
  localparam int ICN_LF_RX_RESET  = 'h010;
  localparam int ICN_LF_LOST      = 'h020;
  localparam int ICN_LF_PRE_SHIFT = 8;

  // tx line flags
  localparam int ICN_LF_TX_ER     = 'h001;

  // start delimiters of the merge sublayer
  localparam int ICN_SMD_E  = 'hD5;
  localparam int ICN_SMD_V  = 'h07;
  localparam int ICN_SMD_R  = 'h19;
  localparam int ICN_SMD_S0 = 'hE6;
  localparam int ICN_SMD_S1 = 'h4C;
  localparam int ICN_SMD_S2 = 'h7F;
  localparam int ICN_SMD_S3 = 'hB3;
  localparam int ICN_SMD_C0 = 'h61;
  localparam int ICN_SMD_C1 = 'h52;
  localparam int ICN_SMD_C2 = 'h9E;
  localparam int ICN_SMD_C3 = 'h2A;

  // port events
  localparam int ICN_EV_TX_RESET_ON  = 1;
  localparam int ICN_EV_TX_RESET_OFF = 2;
  localparam int ICN_EV_TX_CLK_STOP  = 3;
  localparam int ICN_EV_TX_CLK_START = 4;
  localparam int ICN_EV_RX_RESET_ON  = 5;
  localparam int ICN_EV_RX_RESET_OFF = 6;

  // options
  localparam int ICN_OPT_HDR_WINDOW   = 1;
  localparam int ICN_OPT_LEARN_WINDOW = 2;
  localparam int ICN_OPT_END_WINDOW   = 3;
  localparam int ICN_OPT_CMD_WINDOW   = 4;
  localparam int ICN_OPT_AGE_SLACK    = 5;
  localparam int ICN_OPT_LATENCY      = 6;
  localparam int ICN_OPT_VERBOSE      = 7;
  localparam int ICN_OPT_FIFO_CROSSING = 8;
  localparam int ICN_OPT_MM_WINDOW    = 9;

  import "DPI-C" function int icn_model_init(input int num_spur, input int num_trunk);
  import "DPI-C" function void icn_model_set_option(input int option, input longint value);
  import "DPI-C" function int icn_model_reg_write(input int addr, input int data, input int strb,
                                                  input int pslverr, input longint t_ps);
  import "DPI-C" function int icn_model_reg_read(input int addr, input int data, input int pslverr,
                                                 input longint t_ps);
  import "DPI-C" function int icn_model_rx_sv(input int port, input byte unsigned data[],
                                              input int len, input int line_flags,
                                              input longint t_start_ps, input longint t_end_ps);
  import "DPI-C" function int icn_model_tx_sv(input int port, input byte unsigned data[],
                                              input int len, input int line_flags,
                                              input longint t_start_ps);
  import "DPI-C" function int icn_model_host_rx_sv(input byte unsigned data[], input int len,
                                                   input int ingress_port, input longint t_ps);
  import "DPI-C" function int icn_model_port_event(input int port, input int event_code,
                                                   input longint t_ps);
  import "DPI-C" function int icn_model_rx_mpacket_sv(input int port, input int smd,
                                                      input byte unsigned data[], input int len,
                                                      input int line_flags,
                                                      input longint t_start_ps,
                                                      input longint t_end_ps);
  import "DPI-C" function int icn_model_tx_mpacket_sv(input int port, input int smd,
                                                      input byte unsigned data[], input int len,
                                                      input int line_flags,
                                                      input longint t_start_ps);
  import "DPI-C" function int icn_model_tx_completed_sv(inout byte unsigned frame_buf[],
                                                        output longint t_start_ps);
  import "DPI-C" function int icn_model_ptp_sample(input longint t_ps, input longint sec,
                                                   input longint ns);
  import "DPI-C" function int icn_model_counter(input int port, input int counter,
                                                input longint dut_value);
  import "DPI-C" function int icn_model_counter_range(input int port, input int counter,
                                                      output longint lo, output longint hi);
  import "DPI-C" function int icn_model_pending(input int port);
  import "DPI-C" function int icn_model_peek_sv(input int port, inout byte unsigned frame_buf[]);
  import "DPI-C" function int icn_model_report(input string expect_path);
  import "DPI-C" function string icn_model_last_error();
  import "DPI-C" function int icn_model_errors();

  import "DPI-C" function int icn_pcap_open(input string path, input int write);
  import "DPI-C" function int icn_pcap_read_sv(input int handle, inout byte unsigned frame_buf[],
                                               output longint t_ps);
  import "DPI-C" function int icn_pcap_write_sv(input int handle, input byte unsigned data[],
                                                input int len, input longint t_ps);
  import "DPI-C" function int icn_pcap_close(input int handle);

endpackage
