// No input rule: every input of the unit is free
