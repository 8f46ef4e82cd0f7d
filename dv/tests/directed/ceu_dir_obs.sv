// Port observations for the directed tests

typedef struct {
  logic [31:0] addr;
  int ctx;
  longint unsigned cycle;
} ceu_dir_fill_t;

class ceu_dir_obs;
  static bit irq;
  static logic [4:0] headroom_warps[4];
  static logic [8:0] headroom_blocks[4];
  static longint unsigned dispatch_stalls;

  // First cycles after reset
  static bit first_dispatch_offered;
  static bit first_dispatch_taken;
  static bit first_apb_setup;
  static bit second_apb_access;
  static bit second_apb_slverr;
  static logic [31:0] second_apb_prdata;
  static bit done_pending;

  // Fetch bursts
  static ceu_dir_fill_t fills[$];
  static int fills_open[4];
endclass

// Port log of the command race tests, one cycle number for every port
typedef struct {
  longint unsigned cycle;
  int ctx;
} ceu_dir_header_t;

typedef struct {
  longint unsigned setup;
  logic [11:0] addr;
  logic [31:0] data;
  bit write;
  bit done;
  bit slverr;
} ceu_dir_apb_t;

class ceu_dir_race_obs;
  static longint unsigned cycle;
  static ceu_dir_header_t headers[$];
  static ceu_dir_apb_t transfers[$];
  static longint unsigned irq_rises[$];
endclass
