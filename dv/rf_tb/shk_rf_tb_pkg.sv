// Stimulus patterns of the register-file testbench.
package shk_rf_tb_pkg;

  typedef enum logic [2:0] {
    PAT_IDLE,        // no write
    PAT_FILL,        // every word in turn, each read in the next cycle
    PAT_RANDOM,      // random writes and reads
    PAT_NEXT_CYCLE,  // read the word written in the cycle before
    PAT_SAME_CYCLE,  // read the word being written
    PAT_HAMMER,      // one word written and read in every cycle
    PAT_IDLE_WRITE,  // data and address moving with the write enable low
    PAT_MIXED        // random choice of the above in each cycle
  } pattern_e;

endpackage
