// No input rule: every input of the CORDIC is free
