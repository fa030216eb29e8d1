rtl/walk/bnv_walk_pkg.sv
rtl/walk/bnv_walk_desc.sv
rtl/walk/bnv_walk_resolve.sv
rtl/walk/bnv_walk_seg.sv
rtl/walk/bnv_walk_lane.sv
rtl/walk/bnv_walker.sv
