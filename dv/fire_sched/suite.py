SUITES = [
    dict(name="fire_sched", toplevel="ysr_fire_sched", filelist="rtl/fire_sched.f",
         test_module="test_fire_sched", seeds=[1, 2, 3], timeout_minutes=10),
    dict(name="fire_sched_wait", toplevel="ysr_fire_sched", filelist="rtl/fire_sched.f",
         test_module="test_fire_sched_wait", seeds=[1], timeout_minutes=10),
]
