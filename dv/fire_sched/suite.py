SUITES = [
    dict(name="fire_sched", toplevel="ysr_fire_sched", filelist="rtl/fire_sched.f",
         test_module="test_fire_sched", seeds=[1, 2, 3], timeout_minutes=10),
]
