[tasks]
trackers4

[options]
mode prove
depth 6
timeout 120

[engines]
smtbmc bitwuzla

[script]
read_slang -f files.f --top shn_trk_cam_formal
prep -top shn_trk_cam_formal

[file files.f]
shn_pkg.sv
shn_first_set.sv
shn_onehot_enc.sv
shn_trk_cam.sv
shn_trk_cam_checker.sv
shn_trk_cam_formal.sv

[files]
../rtl/shn_pkg.sv
../rtl/common/shn_first_set.sv
../rtl/common/shn_onehot_enc.sv
../rtl/trk/shn_trk_cam.sv
../rtl/trk/shn_trk_cam_checker.sv
shn_trk_cam_formal.sv
