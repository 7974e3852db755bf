+incdir+rtl
rtl/time/abd_time_count.v
rtl/time/abd_time_sync.v
rtl/time/abd_time_servo.v
rtl/time/abd_time_events.v
rtl/time/abd_time.v
