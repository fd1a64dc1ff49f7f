// Port values of fg_top in one clock, as seen by the scoreboard
typedef struct {
  longint cycle;
  bit rst_n;
  bit [11:0] paddr;
  bit psel, penable, pwrite;
  bit [31:0] pwdata;
  bit [3:0] pstrb;
  bit pready;
  bit [31:0] prdata;
  bit pslverr;
  bit [7:0] isense_strobe, isense_valid;
  bit [11:0] isense_code[8];
  bit verr_valid;
  bit [8:0] verr_code;
  bit vin_valid;
  bit [11:0] vin_code;
  bit [11:0] vref_code;
  bit [7:0] hs_on, ls_on;
  bit irq, pgood;
} fg_port_snap_t;
