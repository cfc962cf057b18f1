rtl/db/cw_db.v
