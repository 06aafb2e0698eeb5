// Stage plan of the activation unit, shared by the unit and its lanes
package bnp_act_pkg;
  import bnp_pkg::*;

  localparam int RQ_LATENCY = 5;
  localparam int FN_LATENCY = 5;
  localparam int SCALE_LATENCY = 2;
  // The side path leaves an r chunk's sigmoid at ST_R_OUT, and an n chunk reads it
  // at ST_SCALE. The z row lies between the two, so an n chunk issues at least
  // 2 * ACT_CHUNKS cycles after the r chunk of its cell, and ST_SCALE is placed so
  // that this is always enough. n rows never wait.
  localparam int ST_PARTS = RQ_LATENCY;
  localparam int ST_R_OUT = ST_PARTS + 2 + FN_LATENCY;
  localparam int R_SPACING = 2 * ACT_CHUNKS;
  localparam int ST_SCALE = (ST_R_OUT - R_SPACING + 1 > ST_PARTS) ?
      ST_R_OUT - R_SPACING + 1 : ST_PARTS;
  localparam int ST_GATED = ST_SCALE + SCALE_LATENCY;
  localparam int ST_SUM = ST_GATED + 1;
  localparam int ST_CLAMP = ST_SUM + 1;
  localparam int ST_ACT = ST_CLAMP + FN_LATENCY;
  localparam int ST_SCALED = ST_ACT + RQ_LATENCY;
  localparam int ST_OUT = ST_SCALED + 1;
  localparam int ACT_STAGES = ST_OUT + 1;

endpackage
