// Events the tracker bench drives into its flow model.
package amu_hn_tracker_tb_pkg;
  import amu_hn_pkg::*;

  logic tb_end_valid = 1'b0;
  trk_t tb_end_trk = '0;
  logic tb_restore_valid = 1'b0;
  trk_t tb_restore_trk = '0;

endpackage
