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
