--coverage-line
--coverage-user
rtl_only.vlt
