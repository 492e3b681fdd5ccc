rtl/slice/hyd_slice_pkg.sv
rtl/slice/hyd_victim_sel.sv
rtl/slice/hyd_bank_issue.sv
rtl/slice/hyd_tag_pipe.sv
rtl/slice/hyd_mshr_file.sv
rtl/slice/hyd_wbb.sv
rtl/slice/hyd_slice_rsp.sv
rtl/slice/hyd_walker.sv
rtl/slice/hyd_slice_count.sv
rtl/slice/hyd_slice.sv
