# Free an entry on every piece that is reported, not only the last
s/assign retire = report_valid_reg \& ~part;/assign retire = report_valid_reg;/
