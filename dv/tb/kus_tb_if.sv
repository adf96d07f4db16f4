// Testbench interfaces

// One link between a switch port and its PHY model
interface kus_tb_link_if (
    input logic clk
);
  import kus_pkg::*;

  // slot geometry in the mode in force
  logic          slot_present;
  logic    [2:0] slot_segs;
  logic          phy_rst_n;
  logic          chip_rst_n;

  // receive stream toward the switch, DWs 0 to 8 * slot_segs - 1 of the slot
  rx_dw_t  [RX_BEAT_DWS-1:0] rx;
  // DWs held in the slot's receive FIFO, probed for the storm tests
  int            rx_fifo_level;
  // forces the slot's receive FIFO overflow pulse while set
  bit            rx_fifo_lost_inject;
  // transmit stream from the switch
  seg_t    [3:0] tx;
  logic          tx_ready;

  // PHY status
  logic          linkup;
  logic    [2:0] speed;
  logic    [4:0] width;
  logic          l1;
  logic          hot_reset_rcvd;
  logic          recovered;

  // DL_Up of the port and the port state that the switch's routing sees, probed for directed tests
  logic          dl_up;
  logic          route_up;

  // segments that the port's data link layer takes from its egress FIFO, probed for the removal
  // tests, which must know which requests had started transmission at DL_Down
  seg_t    [3:0] dl_tx;
  logic          dl_tx_take;

  // requests from the switch
  logic          retrain;
  logic          l1_enter;
  logic          l1_exit;
  logic          link_disable;
  logic          hot_reset_send;

  // slot pins, downstream ports only
  logic          card_present;
  logic          attn_btn;
  logic          pwr_fault;
  logic          pwr_en;
  logic          perst_n;
  logic    [1:0] attn_ind;
  logic    [1:0] pwr_ind;
endinterface

// APB3 management port
interface kus_tb_apb_if (
    input logic clk
);
  logic        rst_n;
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [15:0] paddr;
  logic [31:0] pwdata;
  logic [ 3:0] pstrb;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;
  logic        irq;
  longint      cycle;
endinterface
