// Register selector shared by the host interface decode and register stages
package bnp_host_pkg;

  typedef enum logic [5:0] {
    R_NONE,
    R_ID,
    R_CONFIG,
    R_STATUS,
    R_QUANTUM,
    R_COUNTER,
    R_ENABLE,
    R_DRAIN,
    R_ABORT,
    R_RESET,
    R_DRAINED,
    R_HALTED,
    R_IN_RESET,
    R_ENGINES,
    R_WEIGHT,
    R_BUCKET_RATE,
    R_BUCKET_DEPTH,
    R_WIN_BASE_LO,
    R_WIN_BASE_HI,
    R_WIN_LIMIT_LO,
    R_WIN_LIMIT_HI,
    R_DRING_BASE_LO,
    R_DRING_BASE_HI,
    R_DRING_SIZE,
    R_DRING_HEAD,
    R_DRING_TAIL,
    R_CRING_BASE_LO,
    R_CRING_BASE_HI,
    R_CRING_SIZE,
    R_CRING_PROD,
    R_CRING_CONS,
    R_INT_STATUS,
    R_INT_ENABLE,
    R_ERR_STATUS
  } reg_e;

endpackage
