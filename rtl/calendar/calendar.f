-f rtl/common/common.f
rtl/calendar/cht_calendar_rank.sv
rtl/calendar/cht_calendar_group.sv
rtl/calendar/cht_calendar_selector.sv
rtl/calendar/cht_calendar_staging.sv
rtl/calendar/cht_calendar.sv
