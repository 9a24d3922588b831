SUITE_TOPLEVEL := kyl_top
SUITE_FILELIST := rtl/kyl_top.f
SUITE_MODULES := test_track_bursts test_track_reset test_track_binding test_track_port \
  test_track_limits test_track_ignored test_track_convergence test_track_throughput
SUITE_PYTHONPATH := dv/tests/top
SUITE_MODULES += test_track_random test_track_saturation test_track_backpressure
SUITE_RANDOM_INIT := kyl_top
SUITE_SHARDED := 1
