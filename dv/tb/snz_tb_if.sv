// =============================================================================
// snz_tb_if.sv
// Testbench interfaces for CXS, APB, PHY and die control
// =============================================================================

// One CXS port at the widest build, the small build uses the low bits
interface snz_tb_cxs_if (
  input logic clk
);
  logic         valid;
  logic         validchk;
  logic [511:0] data;
  logic [63:0]  datachk;
  logic [35:0]  cntl;
  logic [4:0]   cntlchk;
  logic [2:0]   prcltype;
  logic         prcltypechk;
  logic         last;
  logic         lastchk;
  logic         crdrtn;
  logic         crdrtnchk;
  logic         activereq;
  logic         activereqchk;
  logic         crdgnt;
  logic         crdgntchk;
  logic         activeack;
  logic         activeackchk;
  logic         deacthint;
  logic         deacthintchk;

  // Testbench marker of a raw flit from the upstream driver
  logic         tb_raw;
endinterface

interface snz_tb_apb_if (
  input logic pclk
);
  logic        presetn;
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [3:0]  pstrb;
  logic [2:0]  pprot;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;
endinterface

interface snz_tb_die_if (
  input logic clk
);
  logic rst_n;
  logic phy_ready;
  logic irq;

  // Reset of the attached CXS interfaces: the core reset pin, and one more
  // clock after a core reset of a single clock
  logic cxs_hold = 1'b0;
  logic cxs_rst_n;

  assign cxs_rst_n = rst_n && !cxs_hold;

  // Register block inputs, read only by the coverage
  logic [3:0]      link_state;
  logic [7:0]      ing_state;
  logic [7:0]      egr_state;
  logic [3:0]      cont_mode;
  logic [4:0]      rx_event;
  logic [4:0]      tx_event;
  logic [3:0][6:0] ing_event;
  logic [3:0][1:0] egr_event;
  logic            fatal;

  // FEC link layer state, read only by the coverage
  logic            fec_counted;
  logic [3:0]      fec_corrected;
  logic [3:0]      fec_uncorrectable;
  logic            fec_nak_take;
  logic [8:0]      fec_nak_count;
  logic [4:0]      fec_replay_runs;
  logic            fec_timer_replay;
  logic            fec_held;
  logic            fec_link_up;
  logic            fec_retrain;
  logic            fec_lane_run;
endinterface

// One link direction: the transmitting die's lanes and sideband, and the
// impairments the PHY applies to them
interface snz_tb_phy_if (
  input logic clk
);
  logic [67:0][31:0] tx;
  logic [67:0][31:0] rx;
  logic              sb_tx_valid;
  logic [7:0]        sb_tx_data;
  logic              sb_rx_valid;
  logic [7:0]        sb_rx_data;

  // Impairments
  int unsigned       delay_bits [68];
  logic [67:0]       stuck;
  logic [67:0]       stuck_value;
  int unsigned       error_ppm;
  int unsigned       error_lanes;
  int unsigned       sb_delay;
  int unsigned       seed;
  int unsigned       errors_injected;

  // Random bit errors per bit on every used lane, with gaps drawn between
  // error bits (0 for none)
  real               ber;

  // Targeted corruption: the bits set in flip_mask[i] of the word sent on
  // flip_lane[i] in clock flip_cycle[i] are inverted on its way through. A
  // zero mask inverts bit 0 of the received word that starts inside the
  // word sent, as requests did before masks existed.
  longint            flip_cycle [1024];
  int unsigned       flip_lane [1024];
  logic [31:0]       flip_mask [1024];
  int unsigned       flip_count;
  int unsigned       flips_applied;
endinterface
