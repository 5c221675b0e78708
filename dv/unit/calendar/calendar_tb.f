-f rtl/calendar/calendar.f
dv/unit/calendar/cht_calendar_tb.sv
