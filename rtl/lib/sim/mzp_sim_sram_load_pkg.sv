// Backdoor loads of the SRAM macro models

package mzp_sim_sram_load_pkg;

  // Words to load, by model instance path and word address. A testbench fills the images, then
  // bumps requests, and each model whose path is listed copies its words and removes its image.
  logic [63:0] images[string][int unsigned];
  int unsigned requests = 0;

endpackage
