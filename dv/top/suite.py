SUITES = [
    dict(name="top", toplevel="ysr_top_tb", filelist="dv/top/top_tb.f", test_module="test_top", parameters={},
         ports_only=True, timeout_minutes=30),
    dict(name="top_multi", toplevel="ysr_top_tb", filelist="dv/top/top_tb.f", test_module="test_top_multi",
         parameters={}, ports_only=True, timeout_minutes=30),
    dict(name="top_targets", toplevel="ysr_top_tb", filelist="dv/top/top_tb.f", test_module="test_targets",
         parameters={}, ports_only=True, timeout_minutes=120, slow=True),
    dict(name="top_targets_ci", toplevel="ysr_top_tb", filelist="dv/top/top_tb.f", test_module="test_targets_ci",
         parameters={}, ports_only=True, timeout_minutes=30),
    dict(name="top_targets_faults", toplevel="ysr_top_tb", filelist="dv/top/top_tb.f",
         test_module="test_targets_faults", parameters={}, ports_only=True, timeout_minutes=60),
    dict(name="top_isolation_backlog", toplevel="ysr_top_tb", filelist="dv/top/top_tb.f",
         test_module="test_isolation_backlog", parameters={}, ports_only=True, timeout_minutes=30, slow=True),
    # EndToEnd on the layout build, with every port written to a record for the replay of the netlist
    dict(name="top_layout_record", toplevel="ysr_top_tb", filelist="dv/top/top_tb.f", test_module="test_top",
         testcase="EndToEnd", parameters={}, ports_only=True, timeout_minutes=60, slow=True,
         build_args=["-DYSR_LAYOUT_BUILD", "-DYSR_RECORD"], plusargs=["+ysr_record={build_dir}/end_to_end.rec"],
         env={"YSR_TOP_BUILD": "layout"}),
]
