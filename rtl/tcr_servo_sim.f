-f rtl/tcr_servo.f
