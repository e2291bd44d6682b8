// Instance count of the register-file macro models, read by the RAM tiling test

package bpf_regfile_model_pkg;

  int unsigned macro_count = 0;
  int unsigned macro_bits = 0;

endpackage
