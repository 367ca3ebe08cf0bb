package nb_model_pkg;

  import "DPI-C" function void nbm_init(input int build, input int num_trees);
  import "DPI-C" function void nbm_reg_write(input int addr, input int data);
  import "DPI-C" function int nbm_reg_read(input int addr, output int value);
  import "DPI-C" function void nbm_commit();
  import "DPI-C" function void nbm_commit_abort();
  import "DPI-C" function int nbm_commit_pending();
  import "DPI-C" function int nbm_abort_count();
  import "DPI-C" function int nbm_epoch();
  import "DPI-C" function int nbm_bank();
  import "DPI-C" function int nbm_spy_committed();
  import "DPI-C" function int nbm_model_valid();
  import "DPI-C" function int nbm_prescale_counter(input int algo);
  import "DPI-C" function void nbm_shadow_row_write(input int row, input bit [511:0] data);
  import "DPI-C" function void nbm_features(input bit [1023:0] payload,
                                            output bit [1023:0] features);
  import "DPI-C" function int nbm_tree_leaf(input bit [1023:0] record,
                                            input bit [1023:0] features);
  import "DPI-C" function int nbm_tree_leaf_index(input bit [1023:0] record,
                                                  input bit [1023:0] features);
  import "DPI-C" function int nbm_tree_class_of(input bit [1023:0] record);
  import "DPI-C" function int nbm_sat_score(input int sum);
  import "DPI-C" function void nbm_scores(input bit [1023:0] features, output bit [71:0] scores);
  import "DPI-C" function void nbm_decide(input bit [71:0] scores, input int errored,
                                          input int playback, input bit [31:0] due_in,
                                          output bit [31:0] word, output bit accept,
                                          output bit [31:0] due);
  import "DPI-C" function void nbm_event(input bit [1023:0] payload, input int cause,
                                         input int playback, input bit [31:0] due_in,
                                         output bit [31:0] word, output bit accept,
                                         output bit error, output int epoch,
                                         output bit [71:0] scores, output bit [31:0] due);

  import "DPI-C" function void nbm_mon_window_end();
  import "DPI-C" function int nbm_mon_read(input int addr);

endpackage
