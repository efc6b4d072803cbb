rtl/vpu/mld_vpu_fadd.v
rtl/vpu/mld_vpu_lane_fp.v
rtl/vpu/mld_vpu_lane.v
