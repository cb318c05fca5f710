// Match-action stage alone, top mns_stage
-F ../common/common.f
-F stage.f
