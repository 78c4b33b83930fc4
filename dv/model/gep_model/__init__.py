# Reference model of the framing path
