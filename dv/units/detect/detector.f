// Detector unit test sources, relative to the repository root
rtl/common/pxt_pkg.sv
rtl/detect/pxt_det_pkg.sv
rtl/common/pxt_skid.sv
rtl/common/pxt_ram_1r1w.sv
-f dv/macros/macros.f
rtl/detect/pxt_det_hwin.sv
rtl/detect/pxt_det_read_seq.sv
rtl/detect/pxt_det_colsum.sv
rtl/detect/pxt_det_box.sv
rtl/detect/pxt_det_hgauss.sv
rtl/detect/pxt_det_vgauss.sv
rtl/detect/pxt_det_nms.sv
rtl/detect/pxt_det_cand_buf.sv
rtl/detect/pxt_det_frame_ctrl.sv
rtl/detect/pxt_detector.sv
dv/checkers/pxt_detector_chk.sv
dv/checkers/pxt_detector_cov.sv
dv/checkers/pxt_fifo_chk.sv
dv/checkers/pxt_skid_chk.sv
dv/checkers/pxt_ram_1r1w_chk.sv
dv/checkers/pxt_ram_sp_chk.sv
dv/checkers/binds/pxt_common_binds.sv
dv/checkers/binds/pxt_detector_binds.sv
dv/checkers/binds/pxt_detector_cov_binds.sv
