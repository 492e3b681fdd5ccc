rtl/slice/hyd_slice_pkg.sv
-f rtl/slice/throttle.f
rtl/slice/hyd_victim_sel.sv
rtl/slice/hyd_fill_victim.sv
rtl/slice/hyd_req_buf.sv
rtl/slice/hyd_wait_queue.sv
rtl/slice/hyd_bank_resv.sv
rtl/slice/hyd_bank_issue.sv
rtl/slice/hyd_tag_arrays.sv
rtl/slice/hyd_tag_pipe.sv
rtl/slice/hyd_data_pipe.sv
rtl/slice/hyd_mshr_line_buf.sv
rtl/slice/hyd_mshr_file.sv
rtl/slice/hyd_mshr_reserve.sv
rtl/slice/hyd_wbb.sv
rtl/slice/hyd_slice_rsp.sv
rtl/slice/hyd_walker.sv
rtl/slice/hyd_flush_marks.sv
rtl/slice/hyd_slice_event.sv
rtl/slice/hyd_slice_count.sv
rtl/slice/hyd_slice.sv
