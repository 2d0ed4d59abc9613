// Health monitor model
