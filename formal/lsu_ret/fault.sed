# Free an entry on every piece that reaches stage 2, not only the last
s/assign retire = ret_valid \& ~part;/assign retire = ret_valid;/
